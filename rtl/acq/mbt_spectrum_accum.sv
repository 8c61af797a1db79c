// Power accumulation pass. Reads the FFT output in natural bin order, forms
// re^2 + im^2, aligns it to the block exponent of the first spectrum of the
// average and adds it into the power RAM. The power RAM has one port, so every
// bin takes one read clock and one write clock, and the last pass of an
// average also streams the new sums to the peak search.
module mbt_spectrum_accum #(
    localparam int unsigned BIN_W = 10,
    localparam int unsigned DATA_W = 18,
    localparam int unsigned EXPONENT_W = 4,
    localparam int unsigned POWER_W = 36
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         abort_i,
    input  logic                         start_i,
    input  logic                         first_i,
    input  logic                         stream_i,
    input  logic        [EXPONENT_W-1:0] exponent_i,
    output logic                         busy_o,
    output logic                         done_o,
    output logic                         fft_read_en_o,
    output logic        [     BIN_W-1:0] fft_read_bin_o,
    input  logic signed [    DATA_W-1:0] fft_re_i,
    input  logic signed [    DATA_W-1:0] fft_im_i,
    output logic                         bin_valid_o,
    output logic        [     BIN_W-1:0] bin_o,
    output logic        [   POWER_W-1:0] power_o,
    output logic        [EXPONENT_W-1:0] reference_o
);

  `include "mbt_assert.svh"

  localparam int unsigned BINS = 1024;
  localparam int unsigned PASS_CLOCKS = 2 * BINS + 9;
  localparam int unsigned COUNT_W = 12;
  localparam int unsigned PIECE_W = 6;
  localparam int unsigned PRODUCTS = 6;
  localparam int unsigned PART_W = 2 * PIECE_W + 2;
  localparam int unsigned TERMS = 2 * PRODUCTS;
  localparam int unsigned LEVELS = 5;
  localparam int LEVEL_TERMS[LEVELS+1] = '{12, 8, 6, 4, 3, 2};
  // x = a 2^12 + b 2^6 + c, so x^2 = c^2 + 2bc 2^6 + b^2 2^12 + 2ac 2^12
  // + 2ab 2^18 + a^2 2^24. Shift of each piece product, in that order.
  localparam int PART_SHIFT[PRODUCTS] = '{0, 7, 12, 13, 19, 24};
  localparam int unsigned SUM_W = 38;
  localparam int unsigned LOW_W = 19;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned ACC_LOW_W = 18;
  localparam int unsigned ACC_HIGH_W = POWER_W - ACC_LOW_W;
  localparam int unsigned STAGES = 11;
  localparam logic [POWER_W-1:0] POWER_MAX = '1;

  // Stage k holds the bin read k clocks ago. Stage 1 registers the FFT data
  // straight from the RAM, since the macro output is late, stage 5 also reads
  // the power RAM and stage 10 writes it back.
  localparam int unsigned ST_DATA = 1;
  localparam int unsigned ST_PP = 2;
  localparam int unsigned ST_CSA = 3;
  localparam int unsigned ST_LOW = 4;
  localparam int unsigned ST_POWER = 5;
  localparam int unsigned ST_ALIGN = 6;
  localparam int unsigned ST_ACC_LOW = 7;
  localparam int unsigned ST_ACC_HIGH = 8;
  localparam int unsigned ST_WRITE = 10;

  function automatic logic [2*SUM_W-1:0] csa(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                             input logic [SUM_W-1:0] c);
    csa = {a ^ b ^ c, ((a & b) | (a & c) | (b & c)) << 1};
  endfunction

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------
  logic                         busy_q;
  logic                         done_q;
  logic        [   COUNT_W-1:0] count_q;
  logic                         first_q;
  logic                         stream_q;
  logic signed [  EXPONENT_W:0] shift_q;
  logic        [EXPONENT_W-1:0] reference_q;
  logic        [    STAGES-1:0] stage_q;
  logic        [     BIN_W-1:0] write_bin_q;

  logic                         read_fft;

  assign read_fft = busy_q && !count_q[0] && (32'(count_q) < 2 * BINS) && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      count_q     <= '0;
      first_q     <= 1'b0;
      stream_q    <= 1'b0;
      shift_q     <= '0;
      reference_q <= '0;
      stage_q     <= '0;
      write_bin_q <= '0;
    end else begin
      done_q  <= 1'b0;
      stage_q <= {stage_q[STAGES-2:0], read_fft};
      if (abort_i) begin
        busy_q  <= 1'b0;
        stage_q <= '0;
      end else if (start_i && !busy_q) begin
        busy_q      <= 1'b1;
        count_q     <= '0;
        first_q     <= first_i;
        stream_q    <= stream_i;
        write_bin_q <= '0;
        if (first_i) begin
          reference_q <= exponent_i;
          shift_q     <= '0;
        end else begin
          shift_q <= $signed({1'b0, exponent_i}) - $signed({1'b0, reference_q});
        end
      end else if (busy_q) begin
        count_q <= count_q + 1'b1;
        if (32'(count_q) == PASS_CLOCKS - 1) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
      if (stage_q[ST_WRITE]) begin
        write_bin_q <= write_bin_q + 1'b1;
      end
    end
  end

  assign fft_read_en_o  = read_fft;
  assign fft_read_bin_o = count_q[BIN_W:1];

  // ---------------------------------------------------------------------------
  // Power of the bin
  // ---------------------------------------------------------------------------
  logic signed [ DATA_W-1:0] data_re_q;
  logic signed [ DATA_W-1:0] data_im_q;
  logic signed [ PART_W-1:0] part_q       [       2][PRODUCTS];
  logic        [  SUM_W-1:0] csa_sum_q;
  logic        [  SUM_W-1:0] csa_carry_q;
  logic        [  LOW_W-1:0] low_q;
  logic                      low_carry_q;
  logic        [ HIGH_W-1:0] high_sum_q;
  logic        [ HIGH_W-1:0] high_carry_q;
  logic        [POWER_W-1:0] power_q;

  logic        [  SUM_W-1:0] tree         [LEVELS+1][   TERMS];
  logic        [2*SUM_W-1:0] csa_out;
  logic        [    LOW_W:0] low_sum;

  function automatic logic [SUM_W-1:0] extend_part(input logic signed [PART_W-1:0] value,
                                                   input int shift);
    logic signed [SUM_W-1:0] wide;
    wide        = SUM_W'(value);
    extend_part = wide << shift;
  endfunction

  function automatic logic signed [PART_W-1:0] piece_part(input logic signed [DATA_W-1:0] value,
                                                          input int unsigned index);
    logic signed [PIECE_W:0] a;
    logic signed [PIECE_W:0] b;
    logic signed [PIECE_W:0] c;
    a = (PIECE_W + 1)'($signed(value[DATA_W-1:2*PIECE_W]));
    b = $signed({1'b0, value[2*PIECE_W-1:PIECE_W]});
    c = $signed({1'b0, value[PIECE_W-1:0]});
    case (index)
      0: piece_part = c * c;
      1: piece_part = b * c;
      2: piece_part = b * b;
      3: piece_part = a * c;
      4: piece_part = a * b;
      default: piece_part = a * a;
    endcase
  endfunction

  always_comb begin
    tree = '{default: '0};
    for (int unsigned c = 0; c < 2; c++) begin
      for (int unsigned k = 0; k < PRODUCTS; k++) begin
        tree[0][c*PRODUCTS+k] = extend_part(part_q[c][k], PART_SHIFT[k]);
      end
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int g = 0; g < LEVEL_TERMS[level] / 3; g++) begin
        csa_out = csa(tree[level][3*g], tree[level][3*g+1], tree[level][3*g+2]);
        tree[level+1][2*g] = csa_out[2*SUM_W-1:SUM_W];
        tree[level+1][2*g+1] = csa_out[SUM_W-1:0];
      end
      for (int j = 3 * (LEVEL_TERMS[level] / 3); j < LEVEL_TERMS[level]; j++) begin
        tree[level+1][2*(LEVEL_TERMS[level]/3)+j-3*(LEVEL_TERMS[level]/3)] = tree[level][j];
      end
    end
  end

  assign low_sum = {1'b0, csa_sum_q[LOW_W-1:0]} + {1'b0, csa_carry_q[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_re_q    <= '0;
      data_im_q    <= '0;
      part_q       <= '{default: '0};
      csa_sum_q    <= '0;
      csa_carry_q  <= '0;
      low_q        <= '0;
      low_carry_q  <= 1'b0;
      high_sum_q   <= '0;
      high_carry_q <= '0;
      power_q      <= '0;
    end else begin
      if (stage_q[ST_DATA-1]) begin
        data_re_q <= fft_re_i;
        data_im_q <= fft_im_i;
      end
      if (stage_q[ST_PP-1]) begin
        for (int unsigned k = 0; k < PRODUCTS; k++) begin
          part_q[0][k] <= piece_part(data_re_q, k);
          part_q[1][k] <= piece_part(data_im_q, k);
        end
      end
      if (stage_q[ST_CSA-1]) begin
        csa_sum_q   <= tree[LEVELS][0];
        csa_carry_q <= tree[LEVELS][1];
      end
      if (stage_q[ST_LOW-1]) begin
        low_q        <= low_sum[LOW_W-1:0];
        low_carry_q  <= low_sum[LOW_W];
        high_sum_q   <= csa_sum_q[SUM_W-1:LOW_W];
        high_carry_q <= csa_carry_q[SUM_W-1:LOW_W];
      end
      if (stage_q[ST_POWER-1]) begin
        power_q <= POWER_W'({high_sum_q + high_carry_q + HIGH_W'(low_carry_q), low_q});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Alignment and accumulation
  // ---------------------------------------------------------------------------
  // T = floor(P 4^shift / 256), saturated
  logic signed [EXPONENT_W+2:0] align_amount;
  logic        [ 2*POWER_W-1:0] aligned_left;
  logic        [   POWER_W-1:0] aligned;

  always_comb begin
    align_amount = (EXPONENT_W + 3)'(shift_q) * 2 - 8;
    aligned_left = '0;
    if (align_amount >= 0) begin
      aligned_left = (2 * POWER_W)'(power_q) << align_amount;
      aligned      = (|aligned_left[2*POWER_W-1:POWER_W]) ? POWER_MAX : aligned_left[POWER_W-1:0];
    end else if (align_amount <= -(EXPONENT_W + 3)'(POWER_W)) begin
      aligned = '0;
    end else begin
      aligned = power_q >> (-align_amount);
    end
  end

  logic [   POWER_W-1:0] term_q;
  logic [   POWER_W-1:0] old_q;
  logic [ ACC_LOW_W-1:0] acc_low_q;
  logic                  acc_carry_q;
  logic [ACC_HIGH_W-1:0] acc_old_high_q;
  logic [ACC_HIGH_W-1:0] acc_term_high_q;
  logic [   POWER_W-1:0] sum_q;
  logic [   POWER_W-1:0] power_rdata;
  logic [   ACC_LOW_W:0] acc_low_sum;
  logic [  ACC_HIGH_W:0] acc_high_sum;

  assign acc_low_sum = {1'b0, old_q[ACC_LOW_W-1:0]} + {1'b0, term_q[ACC_LOW_W-1:0]};
  assign acc_high_sum = {1'b0, acc_old_high_q} + {1'b0, acc_term_high_q} + (ACC_HIGH_W + 1)'(acc_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q          <= '0;
      old_q           <= '0;
      acc_low_q       <= '0;
      acc_carry_q     <= 1'b0;
      acc_old_high_q  <= '0;
      acc_term_high_q <= '0;
      sum_q           <= '0;
    end else begin
      if (stage_q[ST_ALIGN-1]) begin
        term_q <= aligned;
        old_q  <= first_q ? '0 : power_rdata;
      end
      if (stage_q[ST_ACC_LOW-1]) begin
        acc_low_q       <= acc_low_sum[ACC_LOW_W-1:0];
        acc_carry_q     <= acc_low_sum[ACC_LOW_W];
        acc_old_high_q  <= old_q[POWER_W-1:ACC_LOW_W];
        acc_term_high_q <= term_q[POWER_W-1:ACC_LOW_W];
      end
      if (stage_q[ST_ACC_HIGH-1]) begin
        sum_q <= acc_high_sum[ACC_HIGH_W] ? POWER_MAX : {acc_high_sum[ACC_HIGH_W-1:0], acc_low_q};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Power RAM: reads on odd clocks, writes on even ones
  // ---------------------------------------------------------------------------
  logic             power_ce;
  logic             power_we;
  logic [BIN_W-1:0] power_addr;
  logic [BIN_W-1:0] read_bin;

  assign read_bin   = BIN_W'((count_q - COUNT_W'(ST_POWER)) >> 1);
  assign power_we   = stage_q[ST_WRITE-1] && busy_q;
  assign power_ce   = power_we || (stage_q[ST_POWER-1] && !first_q && busy_q);
  assign power_addr = power_we ? write_bin_q : read_bin;

  mbt_ram_sp #(
      .DEPTH(BINS),
      .WIDTH(POWER_W)
  ) u_power_ram (
      .clk_i  (clk_i),
      .ce_i   (power_ce),
      .we_i   (power_we),
      .addr_i (power_addr),
      .wdata_i(sum_q),
      .rdata_o(power_rdata)
  );

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign bin_valid_o = power_we && stream_q;
  assign bin_o       = write_bin_q;
  assign power_o     = sum_q;
  assign reference_o = reference_q;

  `MBT_ASSERT(start_when_idle_a, start_i |-> !busy_q, clk_i, rst_ni)
  `MBT_ASSERT(one_access_per_clock_a, !(power_we && stage_q[ST_POWER-1]), clk_i, rst_ni)
  `MBT_ASSERT(write_on_even_clock_a, power_we |-> !count_q[0], clk_i, rst_ni)
  `MBT_ASSERT(fft_read_in_order_a, read_fft |-> fft_read_bin_o == BIN_W'(count_q >> 1), clk_i,
              rst_ni)
  `MBT_ASSERT(stream_spacing_a, bin_valid_o |=> !bin_valid_o, clk_i, rst_ni)
  `MBT_ASSERT(reference_held_in_pass_a, busy_q && $past(busy_q) |-> $stable(reference_q), clk_i,
              rst_ni)

endmodule
