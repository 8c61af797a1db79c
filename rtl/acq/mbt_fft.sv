// 1,024-point radix-2^2 FFT, decimation in frequency, in place in one
// single-port RAM. Five passes of 256 groups run through one butterfly and one
// complex multiplier, each group taking four read and four write clocks, with
// the writes of a group interleaved with the reads of the next. Block floating
// point picks each pass shift from the OR of the magnitudes written by the
// previous pass, and the output sits in bit-reversed order.
module mbt_fft #(
    localparam int unsigned ADDR_W = 10,
    localparam int unsigned DATA_W = 18,
    localparam int unsigned EXPONENT_W = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         abort_i,
    input  logic                         load_valid_i,
    input  logic        [    ADDR_W-1:0] load_addr_i,
    input  logic signed [    DATA_W-1:0] load_re_i,
    input  logic signed [    DATA_W-1:0] load_im_i,
    input  logic                         start_i,
    output logic                         busy_o,
    output logic                         done_o,
    output logic        [EXPONENT_W-1:0] exponent_o,
    input  logic                         read_en_i,
    input  logic        [    ADDR_W-1:0] read_bin_i,
    output logic signed [    DATA_W-1:0] read_re_o,
    output logic signed [    DATA_W-1:0] read_im_o
);

  `include "mbt_assert.svh"

  localparam int unsigned PASSES = 5;
  localparam int unsigned GROUPS = 256;
  localparam int unsigned PASS_CLOCKS = (GROUPS + 1) * 8;
  localparam int unsigned COUNT_W = 12;
  localparam int unsigned BF1_W = DATA_W + 1;
  localparam int unsigned BF2_W = DATA_W + 2;
  localparam int unsigned TW_W = 18;
  localparam int unsigned TW_CHUNK = 6;
  localparam int unsigned DATA_PIECES = 3;
  localparam int unsigned PROD_W = 40;
  localparam int unsigned LOW_W = 20;
  localparam int unsigned HIGH_W = PROD_W - LOW_W;
  localparam int unsigned TW_FRAC = 16;

  typedef enum logic [1:0] {
    FFT_IDLE,
    FFT_SETUP,
    FFT_RUN
  } fft_state_e;

  typedef struct packed {
    logic signed [BF1_W-1:0] re;
    logic signed [BF1_W-1:0] im;
  } bf1_t;

  typedef struct packed {
    logic signed [BF2_W-1:0] re;
    logic signed [BF2_W-1:0] im;
  } bf2_t;

  typedef struct packed {
    logic signed [TW_W-1:0] cos_value;
    logic signed [TW_W-1:0] sin_value;
    logic signed [TW_W-1:0] neg_sin_value;
  } twiddle_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] point;
    logic [7:0] group;
  } tag_t;

  typedef struct packed {
    logic [1:0] quadrant;
    logic [8:0] near_address;
    logic [8:0] far_address;
  } twiddle_index_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Address of point p of group g in pass s: p inserted at bit 2(4-s)
  function automatic logic [ADDR_W-1:0] point_addr(input logic [2:0] pass, input logic [7:0] group,
                                                   input logic [1:0] point);
    case (pass)
      3'd0: point_addr = {point, group};
      3'd1: point_addr = {group[7:6], point, group[5:0]};
      3'd2: point_addr = {group[7:4], point, group[3:0]};
      3'd3: point_addr = {group[7:2], point, group[1:0]};
      default: point_addr = {group, point};
    endcase
  endfunction

  function automatic logic [7:0] twiddle_base(input logic [2:0] pass, input logic [7:0] group);
    case (pass)
      3'd0: twiddle_base = group;
      3'd1: twiddle_base = {group[5:0], 2'b00};
      3'd2: twiddle_base = {group[3:0], 4'b0000};
      3'd3: twiddle_base = {group[1:0], 6'b000000};
      default: twiddle_base = '0;
    endcase
  endfunction

  // Table addresses of exponent e = 256 q + r, formed a clock ahead of the read
  function automatic twiddle_index_t twiddle_index(input logic [9:0] exponent);
    twiddle_index = '{
        quadrant: exponent[9:8],
        near_address: {1'b0, exponent[7:0]},
        far_address: 9'd256 - {1'b0, exponent[7:0]}
    };
  endfunction

  // Signed table and its negation, so that no negation follows the read
  localparam int unsigned TW_ENTRIES = 257;

  typedef logic signed [TW_W-1:0] twiddle_table_t[TW_ENTRIES];

  function automatic twiddle_table_t signed_table(input bit negate);
    for (int r = 0; r < TW_ENTRIES; r++) begin
      signed_table[r] = negate ? -TW_W'(mbt_acq_tables::TWIDDLE_COS[r])
                               : TW_W'(mbt_acq_tables::TWIDDLE_COS[r]);
    end
  endfunction

  localparam twiddle_table_t TW_POSITIVE = signed_table(1'b0);
  localparam twiddle_table_t TW_NEGATIVE = signed_table(1'b1);

  function automatic twiddle_t twiddle_lookup(input twiddle_index_t index);
    logic signed [TW_W-1:0] near;
    logic signed [TW_W-1:0] far;
    logic signed [TW_W-1:0] neg_near;
    logic signed [TW_W-1:0] neg_far;
    logic signed [TW_W-1:0] cos_value;
    logic signed [TW_W-1:0] sin_value;
    logic signed [TW_W-1:0] neg_sin_value;
    // Addresses run 0 to 256, so the ninth bit selects the last entry alone
    near = index.near_address[8] ? TW_POSITIVE[256] : TW_POSITIVE[{1'b0, index.near_address[7:0]}];
    far = index.far_address[8] ? TW_POSITIVE[256] : TW_POSITIVE[{1'b0, index.far_address[7:0]}];
    neg_near = index.near_address[8] ? TW_NEGATIVE[256]
                                     : TW_NEGATIVE[{1'b0, index.near_address[7:0]}];
    neg_far = index.far_address[8] ? TW_NEGATIVE[256] : TW_NEGATIVE[{1'b0, index.far_address[7:0]}];
    case (index.quadrant)
      2'd0: begin
        cos_value     = near;
        sin_value     = far;
        neg_sin_value = neg_far;
      end
      2'd1: begin
        cos_value     = neg_far;
        sin_value     = near;
        neg_sin_value = neg_near;
      end
      2'd2: begin
        cos_value     = neg_near;
        sin_value     = neg_far;
        neg_sin_value = far;
      end
      default: begin
        cos_value     = far;
        sin_value     = neg_near;
        neg_sin_value = near;
      end
    endcase
    twiddle_lookup = '{cos_value: cos_value, sin_value: sin_value, neg_sin_value: neg_sin_value};
  endfunction

  function automatic logic [1:0] shift_from_mask(input logic [DATA_W-1:14] mask);
    if (|mask[DATA_W-1:16]) shift_from_mask = 2'd3;
    else if (mask[15]) shift_from_mask = 2'd2;
    else if (mask[14]) shift_from_mask = 2'd1;
    else shift_from_mask = 2'd0;
  endfunction

  function automatic logic [DATA_W-1:0] magnitude(input logic signed [DATA_W-1:0] value);
    magnitude = value[DATA_W-1] ? (~value + 1'b1) : value;
  endfunction

  // Carry-save 3:2 compression
  function automatic logic [2*PROD_W-1:0] csa(
      input logic [PROD_W-1:0] a, input logic [PROD_W-1:0] b, input logic [PROD_W-1:0] c);
    logic [PROD_W-1:0] sum;
    logic [PROD_W-1:0] carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    csa   = {sum, carry};
  endfunction

  // ---------------------------------------------------------------------------
  // Pass sequencing
  // ---------------------------------------------------------------------------
  fft_state_e                  state_q;
  logic       [           2:0] pass_q;
  logic       [   COUNT_W-1:0] count_q;
  logic       [           1:0] shift_q;
  logic       [EXPONENT_W-1:0] exponent_q;
  logic       [    DATA_W-1:0] mask_q;
  logic                        done_q;

  logic       [           8:0] frame;
  logic       [           2:0] slot;
  logic                        run_read;
  logic       [           1:0] next_shift;

  assign frame      = count_q[11:3];
  assign slot       = count_q[2:0];
  assign run_read   = (state_q == FFT_RUN) && !frame[8] && !slot[2];
  assign next_shift = shift_from_mask(mask_q[DATA_W-1:14]);

  // Write stage, driven by the end of the multiplier pipeline
  logic                     write_valid;
  logic        [ADDR_W-1:0] write_addr;
  logic signed [DATA_W-1:0] write_re;
  logic signed [DATA_W-1:0] write_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= FFT_IDLE;
      pass_q     <= '0;
      count_q    <= '0;
      shift_q    <= '0;
      exponent_q <= '0;
      mask_q     <= '0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // Magnitude mask for the next shift
      if (load_valid_i) begin
        mask_q <= (load_addr_i == '0) ? (magnitude(load_re_i) | magnitude(load_im_i)) :
            (mask_q | magnitude(load_re_i) | magnitude(load_im_i));
      end else if (state_q == FFT_SETUP) begin
        mask_q <= '0;
      end else if (write_valid) begin
        mask_q <= mask_q | magnitude(write_re) | magnitude(write_im);
      end

      if (abort_i) begin
        state_q <= FFT_IDLE;
      end else begin
        case (state_q)
          FFT_IDLE: begin
            if (start_i) begin
              state_q    <= FFT_SETUP;
              pass_q     <= '0;
              exponent_q <= '0;
            end
          end
          FFT_SETUP: begin
            state_q    <= FFT_RUN;
            count_q    <= '0;
            shift_q    <= next_shift;
            exponent_q <= exponent_q + EXPONENT_W'(next_shift);
          end
          default: begin
            count_q <= count_q + 1'b1;
            if (32'(count_q) == PASS_CLOCKS - 1) begin
              if (32'(pass_q) == PASSES - 1) begin
                state_q <= FFT_IDLE;
                done_q  <= 1'b1;
              end else begin
                state_q <= FFT_SETUP;
                pass_q  <= pass_q + 1'b1;
              end
            end
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------
  logic                ram_ce;
  logic                ram_we;
  logic [  ADDR_W-1:0] ram_addr;
  logic [2*DATA_W-1:0] ram_wdata;
  logic [2*DATA_W-1:0] ram_rdata;
  logic [  ADDR_W-1:0] read_addr;

  // Natural bin b holds X[b xor 512], stored at bitrev(b xor 512)
  always_comb begin
    for (int unsigned i = 0; i < ADDR_W; i++) begin
      read_addr[i] = read_bin_i[ADDR_W-1-i];
    end
    read_addr[0] = !read_addr[0];
  end

  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = {write_re, write_im};
    if (load_valid_i) begin
      ram_ce    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = load_addr_i;
      ram_wdata = {load_re_i, load_im_i};
    end else if (write_valid) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = write_addr;
    end else if (run_read) begin
      ram_ce   = 1'b1;
      ram_addr = point_addr(pass_q, frame[7:0], slot[1:0]);
    end else if (read_en_i) begin
      ram_ce   = 1'b1;
      ram_addr = read_addr;
    end
  end

  mbt_ram_sp #(
      .DEPTH(1024),
      .WIDTH(2 * DATA_W)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign read_re_o = ram_rdata[2*DATA_W-1:DATA_W];
  assign read_im_o = ram_rdata[DATA_W-1:0];

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  tag_t                        read_tag_q;
  logic signed    [DATA_W-1:0] x_re_q        [          4];
  logic signed    [DATA_W-1:0] x_im_q        [          4];
  logic                        bf1_go_q;
  logic           [       7:0] bf1_group_q;
  bf1_t                        a_q           [          4];
  logic                        bf2_go_q;
  logic           [       7:0] bf2_group_q;
  bf2_t                        y_q           [          4];
  twiddle_index_t              feed_index_q  [          4];
  twiddle_index_t              next_index_q;
  logic           [       7:0] feed_group_q;
  logic                        feed_active_q;
  logic           [       1:0] feed_point_q;
  // One twiddle register per data piece, and the imaginary products take the
  // cosine from a copy of their own. The copies are kept apart in synthesis so
  // that no twiddle bit drives more than one piece array.
  (* keep *)twiddle_t                    twiddle_q     [DATA_PIECES];
  (* keep *)logic signed    [  TW_W-1:0] cos_copy_q    [DATA_PIECES];
  // The point in the multiplier is held in one copy for each pair of
  // products and twiddle chunk, so every data bit drives one short array
  localparam int unsigned FEED_COPIES = 3;
  (* keep *) bf2_t feed_q[2][FEED_COPIES];

  // Twiddle exponent for output point p: d(p) x base, d = (0, 2, 1, 3)
  function automatic logic [9:0] point_exponent(input logic [1:0] point, input logic [7:0] base);
    case (point)
      2'd0: point_exponent = '0;
      2'd1: point_exponent = {1'b0, base, 1'b0};
      2'd2: point_exponent = {2'b00, base};
      default: point_exponent = {2'b00, base} + {1'b0, base, 1'b0};
    endcase
  endfunction

  logic [7:0] bf2_base;
  assign bf2_base = twiddle_base(pass_q, bf2_group_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q    <= '0;
      x_re_q        <= '{default: '0};
      x_im_q        <= '{default: '0};
      bf1_go_q      <= 1'b0;
      bf1_group_q   <= '0;
      a_q           <= '{default: '0};
      bf2_go_q      <= 1'b0;
      bf2_group_q   <= '0;
      y_q           <= '{default: '0};
      feed_index_q  <= '{default: '0};
      next_index_q  <= '0;
      feed_group_q  <= '0;
      feed_active_q <= 1'b0;
      feed_point_q  <= '0;
      twiddle_q     <= '{default: '0};
      // The copy resets to a different value so that synthesis does not
      // merge it back into twiddle_q. The reset value is never used.
      cos_copy_q    <= '{default: '1};
      feed_q        <= '{default: '1};
    end else begin
      // Read returns
      read_tag_q <= '{valid: run_read && !abort_i, point: slot[1:0], group: frame[7:0]};
      if (read_tag_q.valid) begin
        x_re_q[read_tag_q.point] <= ram_rdata[2*DATA_W-1:DATA_W];
        x_im_q[read_tag_q.point] <= ram_rdata[DATA_W-1:0];
      end
      bf1_go_q    <= read_tag_q.valid && (read_tag_q.point == 2'd3) && !abort_i;
      bf1_group_q <= read_tag_q.group;

      // First radix-2 stage
      if (bf1_go_q) begin
        a_q[0].re <= BF1_W'(x_re_q[0]) + BF1_W'(x_re_q[2]);
        a_q[0].im <= BF1_W'(x_im_q[0]) + BF1_W'(x_im_q[2]);
        a_q[1].re <= BF1_W'(x_re_q[1]) + BF1_W'(x_re_q[3]);
        a_q[1].im <= BF1_W'(x_im_q[1]) + BF1_W'(x_im_q[3]);
        a_q[2].re <= BF1_W'(x_re_q[0]) - BF1_W'(x_re_q[2]);
        a_q[2].im <= BF1_W'(x_im_q[0]) - BF1_W'(x_im_q[2]);
        a_q[3].re <= BF1_W'(x_re_q[1]) - BF1_W'(x_re_q[3]);
        a_q[3].im <= BF1_W'(x_im_q[1]) - BF1_W'(x_im_q[3]);
      end
      bf2_go_q    <= bf1_go_q && !abort_i;
      bf2_group_q <= bf1_group_q;

      // Second stage, with a3 turned by -j
      if (bf2_go_q) begin
        y_q[0].re <= BF2_W'(a_q[0].re) + BF2_W'(a_q[1].re);
        y_q[0].im <= BF2_W'(a_q[0].im) + BF2_W'(a_q[1].im);
        y_q[1].re <= BF2_W'(a_q[0].re) - BF2_W'(a_q[1].re);
        y_q[1].im <= BF2_W'(a_q[0].im) - BF2_W'(a_q[1].im);
        y_q[2].re <= BF2_W'(a_q[2].re) + BF2_W'(a_q[3].im);
        y_q[2].im <= BF2_W'(a_q[2].im) - BF2_W'(a_q[3].re);
        y_q[3].re <= BF2_W'(a_q[2].re) - BF2_W'(a_q[3].im);
        y_q[3].im <= BF2_W'(a_q[2].im) + BF2_W'(a_q[3].re);
        for (int unsigned p = 0; p < 2; p++) begin
          for (int unsigned k = 0; k < FEED_COPIES; k++) begin
            feed_q[p][k].re <= BF2_W'(a_q[0].re) + BF2_W'(a_q[1].re);
            feed_q[p][k].im <= BF2_W'(a_q[0].im) + BF2_W'(a_q[1].im);
          end
        end
        feed_group_q <= bf2_group_q;
        twiddle_q    <= '{default: twiddle_lookup(twiddle_index('0))};
        cos_copy_q   <= '{default: twiddle_lookup(twiddle_index('0)).cos_value};
        for (int unsigned p = 1; p < 4; p++) begin
          feed_index_q[p] <= twiddle_index(point_exponent(2'(p), bf2_base));
        end
        next_index_q <= twiddle_index(point_exponent(2'd1, bf2_base));
      end else if (feed_active_q) begin
        twiddle_q    <= '{default: twiddle_lookup(next_index_q)};
        cos_copy_q   <= '{default: twiddle_lookup(next_index_q).cos_value};
        next_index_q <= feed_index_q[feed_point_q+2'd2];
      end

      // The points rotate through y_q[0], so the multiplier reads a register
      // and not a four-way select of its data
      if (!bf2_go_q && feed_active_q && !abort_i) begin
        y_q <= '{y_q[1], y_q[2], y_q[3], y_q[0]};
        for (int unsigned p = 0; p < 2; p++) begin
          for (int unsigned k = 0; k < FEED_COPIES; k++) begin
            feed_q[p][k] <= y_q[1];
          end
        end
      end

      // Four points into the multiplier, one per clock
      if (abort_i) begin
        feed_active_q <= 1'b0;
      end else if (bf2_go_q) begin
        feed_active_q <= 1'b1;
        feed_point_q  <= '0;
      end else if (feed_active_q) begin
        feed_point_q <= feed_point_q + 1'b1;
        if (feed_point_q == 2'd3) begin
          feed_active_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Complex multiplier
  // ---------------------------------------------------------------------------
  // Each real product is split into 3 x 3 pieces (7-bit data pieces by 6-bit
  // twiddle chunks), so every piece is a short array with a short carry chain.
  // The eighteen pieces of a component meet in a carry-save tree, and a
  // two-chunk add finishes it, so no adder is wider than 20 bits.
  localparam int unsigned TW_PIECES = 3;
  localparam int unsigned PIECES = DATA_PIECES * TW_PIECES;
  localparam int unsigned DATA_PIECE_W = 7;
  localparam int unsigned PP_W = DATA_PIECE_W + TW_CHUNK + 2;
  localparam int unsigned TERMS = 2 * PIECES;
  localparam int unsigned LEVELS = 6;
  localparam int LEVEL_TERMS[LEVELS+1] = '{18, 12, 8, 6, 4, 3, 2};


  // Piece d of the data times chunk k of the twiddle, signed in the top pieces
  function automatic logic signed [PP_W-1:0] piece_product(
      input logic signed [BF2_W-1:0] value, input logic signed [TW_W-1:0] weight,
      input int unsigned d, input int unsigned k);
    logic signed [DATA_PIECE_W:0] data_piece;
    logic signed [    TW_CHUNK:0] weight_piece;
    case (d)
      0: data_piece = $signed({1'b0, value[DATA_PIECE_W-1:0]});
      1: data_piece = $signed({1'b0, value[2*DATA_PIECE_W-1:DATA_PIECE_W]});
      default: data_piece = (DATA_PIECE_W + 1)'($signed(value[BF2_W-1:2*DATA_PIECE_W]));
    endcase
    case (k)
      0: weight_piece = $signed({1'b0, weight[TW_CHUNK-1:0]});
      1: weight_piece = $signed({1'b0, weight[2*TW_CHUNK-1:TW_CHUNK]});
      default: weight_piece = $signed({weight[TW_W-1], weight[TW_W-1:2*TW_CHUNK]});
    endcase
    piece_product = data_piece * weight_piece;
  endfunction

  function automatic logic [PROD_W-1:0] extend_piece(input logic signed [PP_W-1:0] value,
                                                     input int unsigned d, input int unsigned k);
    logic signed [PROD_W-1:0] wide;
    wide         = PROD_W'(value);
    extend_piece = wide << (d * DATA_PIECE_W + k * TW_CHUNK);
  endfunction

  tag_t                       pp_tag_q;
  logic signed [    PP_W-1:0] pp_q        [4] [  PIECES];
  tag_t                       csa_tag_q;
  logic        [  PROD_W-1:0] csa_sum_q   [2];
  logic        [  PROD_W-1:0] csa_carry_q [2];
  tag_t                       low_tag_q;
  logic        [   LOW_W-1:0] low_q       [2];
  logic                       low_carry_q [2];
  logic        [  HIGH_W-1:0] high_sum_q  [2];
  logic        [  HIGH_W-1:0] high_carry_q[2];
  tag_t                       full_tag_q;
  logic        [  PROD_W-1:0] full_q      [2];
  logic                       round_up_q  [2];
  tag_t                       out_tag_q;
  logic signed [  DATA_W-1:0] out_q       [2];

  logic        [  PROD_W-1:0] tree        [2] [LEVELS+1] [TERMS];
  logic        [2*PROD_W-1:0] csa_out;
  logic        [     LOW_W:0] low_sum     [2];
  logic                       round_up    [2];
  logic signed [  DATA_W-1:0] rounded     [2];

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      tree[c] = '{default: '0};
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned d = 0; d < DATA_PIECES; d++) begin
          for (int unsigned k = 0; k < TW_PIECES; k++) begin
            tree[c][0][p*PIECES+d*TW_PIECES+k] = extend_piece(pp_q[2*c+p][d*TW_PIECES+k], d, k);
          end
        end
      end
      for (int level = 0; level < LEVELS; level++) begin
        for (int g = 0; g < LEVEL_TERMS[level] / 3; g++) begin
          csa_out = csa(tree[c][level][3*g], tree[c][level][3*g+1], tree[c][level][3*g+2]);
          tree[c][level+1][2*g] = csa_out[2*PROD_W-1:PROD_W];
          tree[c][level+1][2*g+1] = csa_out[PROD_W-1:0];
        end
        for (int j = 3 * (LEVEL_TERMS[level] / 3); j < LEVEL_TERMS[level]; j++) begin
          tree[c][level+1][2*(LEVEL_TERMS[level]/3)+j-3*(LEVEL_TERMS[level]/3)] = tree[c][level][j];
        end
      end
      low_sum[c] = {1'b0, csa_sum_q[c][LOW_W-1:0]} + {1'b0, csa_carry_q[c][LOW_W-1:0]};
    end
  end

  // Convergent rounding by 16 + shift, decided from the low chunk
  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      case (shift_q)
        2'd0: round_up[c] = low_q[c][15] && ((|low_q[c][14:0]) || low_q[c][16]);
        2'd1: round_up[c] = low_q[c][16] && ((|low_q[c][15:0]) || low_q[c][17]);
        2'd2: round_up[c] = low_q[c][17] && ((|low_q[c][16:0]) || low_q[c][18]);
        default: round_up[c] = low_q[c][18] && ((|low_q[c][17:0]) || low_q[c][19]);
      endcase
      case (shift_q)
        2'd0: rounded[c] = full_q[c][TW_FRAC+DATA_W-1:TW_FRAC];
        2'd1: rounded[c] = full_q[c][TW_FRAC+DATA_W:TW_FRAC+1];
        2'd2: rounded[c] = full_q[c][TW_FRAC+DATA_W+1:TW_FRAC+2];
        default: rounded[c] = full_q[c][TW_FRAC+DATA_W+2:TW_FRAC+3];
      endcase
      rounded[c] = rounded[c] + DATA_W'(round_up_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pp_tag_q     <= '0;
      pp_q         <= '{default: '0};
      csa_tag_q    <= '0;
      csa_sum_q    <= '{default: '0};
      csa_carry_q  <= '{default: '0};
      low_tag_q    <= '0;
      low_q        <= '{default: '0};
      low_carry_q  <= '{default: '0};
      high_sum_q   <= '{default: '0};
      high_carry_q <= '{default: '0};
      full_tag_q   <= '0;
      full_q       <= '{default: '0};
      round_up_q   <= '{default: '0};
      out_tag_q    <= '0;
      out_q        <= '{default: '0};
    end else begin
      // Partial products: re = yr C + yi S, im = yi C - yr S
      pp_tag_q <= '{valid: feed_active_q && !abort_i, point: feed_point_q, group: feed_group_q};
      for (int unsigned d = 0; d < DATA_PIECES; d++) begin
        for (int unsigned k = 0; k < TW_PIECES; k++) begin
          pp_q[0][d*TW_PIECES+k] <= piece_product(feed_q[0][k].re, twiddle_q[d].cos_value, d, k);
          pp_q[1][d*TW_PIECES+k] <= piece_product(feed_q[0][k].im, twiddle_q[d].sin_value, d, k);
          pp_q[2][d*TW_PIECES+k] <= piece_product(feed_q[1][k].im, cos_copy_q[d], d, k);
          pp_q[3][d*TW_PIECES+k] <= piece_product(
              feed_q[1][k].re, twiddle_q[d].neg_sin_value, d, k
          );
        end
      end

      // Carry-save sum
      csa_tag_q <= abort_i ? '0 : pp_tag_q;
      for (int unsigned c = 0; c < 2; c++) begin
        csa_sum_q[c]   <= tree[c][LEVELS][0];
        csa_carry_q[c] <= tree[c][LEVELS][1];
      end

      // Low chunk
      low_tag_q <= abort_i ? '0 : csa_tag_q;
      for (int unsigned c = 0; c < 2; c++) begin
        low_q[c]        <= low_sum[c][LOW_W-1:0];
        low_carry_q[c]  <= low_sum[c][LOW_W];
        high_sum_q[c]   <= csa_sum_q[c][PROD_W-1:LOW_W];
        high_carry_q[c] <= csa_carry_q[c][PROD_W-1:LOW_W];
      end

      // High chunk
      full_tag_q <= abort_i ? '0 : low_tag_q;
      for (int unsigned c = 0; c < 2; c++) begin
        full_q[c] <= {high_sum_q[c] + high_carry_q[c] + HIGH_W'(low_carry_q[c]), low_q[c]};
        round_up_q[c] <= round_up[c];
      end

      // Rounded result
      out_tag_q <= abort_i ? '0 : full_tag_q;
      for (int unsigned c = 0; c < 2; c++) begin
        out_q[c] <= rounded[c];
      end
    end
  end

  assign write_valid = out_tag_q.valid;
  assign write_addr  = point_addr(pass_q, out_tag_q.group, out_tag_q.point);
  assign write_re    = out_q[0];
  assign write_im    = out_q[1];

  assign busy_o      = (state_q != FFT_IDLE);
  assign done_o      = done_q;
  assign exponent_o  = exponent_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [PROD_W-1:0] full_sign_bits[2];
  logic              full_fits     [2];
  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      full_sign_bits[c] = PROD_W'($signed(full_q[c]) >>> (TW_FRAC + DATA_W - 1 + 32'(shift_q)));
      full_fits[c] = (full_sign_bits[c] == '0) || (&full_sign_bits[c]);
    end
  end

  `MBT_ASSERT(writes_in_write_slots_a, write_valid && state_q == FFT_RUN |-> slot[2], clk_i, rst_ni)
  `MBT_ASSERT(no_read_on_write_a, write_valid |-> !run_read, clk_i, rst_ni)
  `MBT_ASSERT(load_only_idle_a, load_valid_i |-> state_q == FFT_IDLE && !write_valid, clk_i, rst_ni)
  `MBT_ASSERT(read_only_idle_a, read_en_i |-> state_q == FFT_IDLE && !write_valid && !load_valid_i,
              clk_i, rst_ni)
  `MBT_ASSERT(start_only_idle_a, start_i |-> state_q == FFT_IDLE, clk_i, rst_ni)
  `MBT_ASSERT(writes_end_with_pass_a, state_q == FFT_SETUP |-> !write_valid && !full_tag_q.valid,
              clk_i, rst_ni)
  `MBT_ASSERT(result_fits_re_a, full_tag_q.valid |-> full_fits[0], clk_i, rst_ni)
  `MBT_ASSERT(result_fits_im_a, full_tag_q.valid |-> full_fits[1], clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(ram_ce_known_a, ram_ce, clk_i, rst_ni)

  `MBT_ASSERT(feed_copies_match_a,
              feed_active_q |-> feed_q[0][0] == y_q[0] && feed_q[1][2] == y_q[0], clk_i, rst_ni)
  `MBT_ASSERT(feed_copy_count_a, FEED_COPIES == TW_PIECES, clk_i, rst_ni)

endmodule
