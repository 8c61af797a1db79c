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
    output logic        [   POWER_W-1:0] power_o
);

  `include "mbt_assert.svh"

  localparam int unsigned BINS = 1024;
  localparam int unsigned PASS_CLOCKS = 2 * BINS + 8;
  localparam int unsigned COUNT_W = 12;
  localparam int unsigned SPLIT = 9;
  localparam int unsigned PP_LOW_W = DATA_W + SPLIT + 1;
  localparam int unsigned PP_HIGH_W = DATA_W + DATA_W - SPLIT;
  localparam int unsigned SUM_W = 38;
  localparam int unsigned LOW_W = 19;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned ACC_LOW_W = 18;
  localparam int unsigned ACC_HIGH_W = POWER_W - ACC_LOW_W;
  localparam int unsigned STAGES = 10;
  localparam logic [POWER_W-1:0] POWER_MAX = '1;

  // Stage k holds the bin read k clocks ago. Stage 1 takes the FFT data,
  // stage 4 also reads the power RAM and stage 9 writes it back.
  localparam int unsigned ST_PP = 1;
  localparam int unsigned ST_CSA = 2;
  localparam int unsigned ST_LOW = 3;
  localparam int unsigned ST_POWER = 4;
  localparam int unsigned ST_ALIGN = 5;
  localparam int unsigned ST_ACC_LOW = 6;
  localparam int unsigned ST_ACC_HIGH = 7;
  localparam int unsigned ST_WRITE = 9;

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
  logic signed [ PP_LOW_W-1:0] pp_low_q     [2];
  logic signed [PP_HIGH_W-1:0] pp_high_q    [2];
  logic        [    SUM_W-1:0] csa_sum_q;
  logic        [    SUM_W-1:0] csa_carry_q;
  logic        [    LOW_W-1:0] low_q;
  logic                        low_carry_q;
  logic        [   HIGH_W-1:0] high_sum_q;
  logic        [   HIGH_W-1:0] high_carry_q;
  logic        [  POWER_W-1:0] power_q;

  logic        [  2*SUM_W-1:0] csa_first;
  logic        [  2*SUM_W-1:0] csa_second;
  logic        [      LOW_W:0] low_sum;

  function automatic logic [SUM_W-1:0] extend_low(input logic signed [PP_LOW_W-1:0] value);
    extend_low = SUM_W'(value);
  endfunction

  function automatic logic [SUM_W-1:0] extend_high(input logic signed [PP_HIGH_W-1:0] value);
    logic signed [SUM_W-1:0] wide;
    wide        = SUM_W'(value);
    extend_high = wide << SPLIT;
  endfunction

  assign csa_first = csa(
      extend_low(pp_low_q[0]), extend_high(pp_high_q[0]), extend_low(pp_low_q[1])
  );
  assign csa_second = csa(
      csa_first[2*SUM_W-1:SUM_W], csa_first[SUM_W-1:0], extend_high(pp_high_q[1])
  );
  assign low_sum = {1'b0, csa_sum_q[LOW_W-1:0]} + {1'b0, csa_carry_q[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pp_low_q     <= '{default: '0};
      pp_high_q    <= '{default: '0};
      csa_sum_q    <= '0;
      csa_carry_q  <= '0;
      low_q        <= '0;
      low_carry_q  <= 1'b0;
      high_sum_q   <= '0;
      high_carry_q <= '0;
      power_q      <= '0;
    end else begin
      if (stage_q[ST_PP-1]) begin
        pp_low_q[0]  <= fft_re_i * $signed({1'b0, fft_re_i[SPLIT-1:0]});
        pp_high_q[0] <= fft_re_i * $signed(fft_re_i[DATA_W-1:SPLIT]);
        pp_low_q[1]  <= fft_im_i * $signed({1'b0, fft_im_i[SPLIT-1:0]});
        pp_high_q[1] <= fft_im_i * $signed(fft_im_i[DATA_W-1:SPLIT]);
      end
      if (stage_q[ST_CSA-1]) begin
        csa_sum_q   <= csa_second[2*SUM_W-1:SUM_W];
        csa_carry_q <= csa_second[SUM_W-1:0];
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
  // Power RAM: reads on even clocks, writes on odd ones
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

  `MBT_ASSERT(start_when_idle_a, start_i |-> !busy_q, clk_i, rst_ni)
  `MBT_ASSERT(one_access_per_clock_a, !(power_we && stage_q[ST_POWER-1]), clk_i, rst_ni)
  `MBT_ASSERT(write_on_odd_clock_a, power_we |-> count_q[0], clk_i, rst_ni)
  `MBT_ASSERT(fft_read_in_order_a, read_fft |-> fft_read_bin_o == BIN_W'(count_q >> 1), clk_i,
              rst_ni)
  `MBT_ASSERT(stream_spacing_a, bin_valid_o |=> !bin_valid_o, clk_i, rst_ni)

endmodule
