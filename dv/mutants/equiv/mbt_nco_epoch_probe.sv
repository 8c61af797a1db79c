// NCO with the operand of its clamp_fresh_a check brought out as a port
module mbt_nco_epoch_probe
  import mbt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  nco_cmd_t                  cmd_i,
    input  phase_word_t               phase_word_i,
    input  freq_t                     limit_lo_i,
    input  freq_t                     limit_hi_i,
    output logic                      theta_valid_o,
    output logic        [PHASE_W-1:0] theta_o,
    output nco_status_t               status_o,
    output logic                      clamp_fresh_o
);

  mbt_nco u_nco (
      .clk_i,
      .rst_ni,
      .valid_i,
      .cmd_i,
      .phase_word_i,
      .limit_lo_i,
      .limit_hi_i,
      .theta_valid_o,
      .theta_o,
      .status_o
  );

  // $past(epoch_q, 4) of the check, sampled in every clock as the simulator does
  logic [3:0][7:0] epoch_past_q;

  always_ff @(posedge clk_i) epoch_past_q <= {epoch_past_q[2:0], u_nco.epoch_q};

  assign clamp_fresh_o = !u_nco.clamp_apply || epoch_past_q[3] == u_nco.epoch_q;

endmodule
