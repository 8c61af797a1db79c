// Costas phase detector on the on-time interpolants
//
// The CORDIC gives the angle of each symbol, and the error is that angle taken
// modulo 2 pi / M and centred, after a rotation by an eighth of a turn for
// QPSK. The lock input cos(M e) comes from the receiver's quarter-wave table
// one clock after the error.
module mbt_tlm_costas
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
  import mbt_track_tables_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  tlm_mod_e           modulation_i,
    input  tlm_interp_t        symbol_i,
    output logic               valid_o,
    output logic signed [23:0] error_o,
    output logic               lock_valid_o,
    output logic signed [15:0] lock_cos_o
);

  `include "mbt_assert.svh"

  localparam int unsigned CORDIC_SCALE = 5;

  typedef struct packed {
    logic     zero;
    tlm_mod_e modulation;
  } tag_t;

  // CORDIC input
  logic               cordic_valid_q;
  logic signed [23:0] x_q;
  logic signed [23:0] y_q;
  tag_t               tag_q;
  logic               symbol_valid;

  assign symbol_valid = symbol_i.valid && symbol_i.on_time;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_valid_q <= 1'b0;
    end else begin
      cordic_valid_q <= symbol_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (symbol_valid) begin
      x_q              <= 24'(symbol_i.data.re) <<< CORDIC_SCALE;
      y_q              <= 24'(symbol_i.data.im) <<< CORDIC_SCALE;
      tag_q.zero       <= symbol_i.data.re == '0 && symbol_i.data.im == '0;
      tag_q.modulation <= modulation_i;
    end
  end

  logic               angle_valid;
  logic signed [23:0] angle;
  tag_t               angle_tag;

  mbt_cordic #(
      .TAG_W($bits(tag_t))
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_valid_q),
      .x_i    (x_q),
      .y_i    (y_q),
      .tag_i  (tag_q),
      .valid_o(angle_valid),
      .angle_o(angle),
      .tag_o  (angle_tag)
  );

  logic unused_angle_sign;
  assign unused_angle_sign = angle[23];

  // Error modulo 2 pi / M
  // Taking an eighth of a turn off the angle only flips bit 21 of the 22 bits
  // that QPSK keeps, so the rotation needs no adder.
  logic signed [23:0] error;
  logic        [ 9:0] index;
  logic        [ 9:0] index_q;
  logic               zero_q;

  always_comb begin
    if (angle_tag.zero) begin
      error = '0;
    end else if (angle_tag.modulation == TLM_QPSK) begin
      error = {{3{!angle[21]}}, angle[20:0]};
    end else begin
      error = {angle[22], angle[22:0]};
    end
    index = (angle_tag.modulation == TLM_QPSK) ? error[21:12] : error[22:13];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      error_o <= '0;
      index_q <= '0;
      zero_q  <= 1'b0;
    end else begin
      valid_o <= angle_valid;
      if (angle_valid) begin
        error_o <= error;
        index_q <= index;
        zero_q  <= angle_tag.zero;
      end
    end
  end

  // Lock input
  logic [7:0] entry;

  assign entry = index_q[8] ? ~index_q[7:0] : index_q[7:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_o <= 1'b0;
      lock_cos_o   <= '0;
    end else begin
      lock_valid_o <= valid_o;
      if (valid_o) begin
        if (zero_q) begin
          lock_cos_o <= '0;
        end else if (index_q[9] ^ index_q[8]) begin
          lock_cos_o <= -$signed(COS_QUARTER[entry]);
        end else begin
          lock_cos_o <= $signed(COS_QUARTER[entry]);
        end
      end
    end
  end

  `MBT_ASSERT_KNOWN(valid_known_a, valid_o, clk_i, rst_ni)
  `MBT_ASSERT(error_range_a,
              valid_o |-> (error_o >= -24'sd4194304 && error_o < 24'sd4194304), clk_i, rst_ni)
  `MBT_ASSERT(lock_follows_error_a, valid_o |=> lock_valid_o, clk_i, rst_ni)
  `MBT_COVER(zero_symbol_c, valid_o && zero_q, clk_i, rst_ni)

endmodule
