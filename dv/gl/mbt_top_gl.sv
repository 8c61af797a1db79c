// Synthesized netlist in place of mbt_top, for the top-level testbench

// The testbench reads some block ports by hierarchical name, as structures.
// The netlist keeps those ports as plain vectors, so each block that the
// testbench reads gets a named block here with the same signals, cast back to
// their types. The netlist's top is renamed mbt_top_gates at build time.
module mbt_top
  import mbt_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     adc_valid_i,
    input  adc_word_t [CHANNELS-1:0] adc_data_i,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic      [        11:0] paddr_i,
    input  logic      [        31:0] pwdata_i,
    input  logic      [         3:0] pstrb_i,
    input  logic      [         2:0] pprot_i,
    output logic                     pready_o,
    output logic      [        31:0] prdata_o,
    output logic                     pslverr_o,
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic      [        63:0] m_axis_tdata_o,
    output logic                     m_axis_tlast_o,
    input  logic                     pps_i
);

  // The netlist takes the testbench's reset on the next falling clock edge,
  // because a reset that changes between edges keeps the simulator's compiled
  // two-state build from its fast form. A reset asserted by the testbench
  // reaches the netlist up to half a clock late, and a release made just
  // after a rising edge still meets the same rising edge of the synchronizer.
  logic rst_edge_n;

  always_ff @(negedge clk_i) rst_edge_n <= rst_ni;

  mbt_top_gates u_gates (
      .rst_ni(rst_edge_n),
      .*
  );

  // Block ports read by the testbench
  if (1) begin : u_frontend
    frontend_cfg_t cfg_i;
    nco_status_t nco_status_o;
    logic [PHASE_W-1:0] nco_phase_o;
    sat_flags_t sat_o;
    assign cfg_i = frontend_cfg_t'(u_gates.u_frontend.cfg_i);
    assign nco_status_o = nco_status_t'(u_gates.u_frontend.nco_status_o);
    assign nco_phase_o = u_gates.u_frontend.nco_phase_o;
    assign sat_o = sat_flags_t'(u_gates.u_frontend.sat_o);
  end

  if (1) begin : u_decim
    decim_cfg_t cfg_i;
    loop_set_t set_o;
    assign cfg_i = decim_cfg_t'(u_gates.u_decim.cfg_i);
    assign set_o = loop_set_t'(u_gates.u_decim.set_o);
  end

  if (1) begin : u_acq
    acq_cfg_t cfg_i;
    acq_ctrl_t ctrl_i;
    assign cfg_i = acq_cfg_t'(u_gates.u_acq.cfg_i);
    assign ctrl_i = acq_ctrl_t'(u_gates.u_acq.ctrl_i);
  end

  if (1) begin : u_agc
    loop_set_t set_i;
    loop_set_t set_o;
    assign set_i = loop_set_t'(u_gates.u_agc.set_i);
    assign set_o = loop_set_t'(u_gates.u_agc.set_o);
  end

  if (1) begin : u_meas
    meas_cfg_t cfg_i;
    loop_set_t set_i;
    meas_result_t result_o;
    assign cfg_i = meas_cfg_t'(u_gates.u_meas.cfg_i);
    assign set_i = loop_set_t'(u_gates.u_meas.set_i);
    assign result_o = meas_result_t'(u_gates.u_meas.result_o);
  end

  if (1) begin : u_track
    track_cfg_t cfg_i;
    coh_sum_t sum_o;
    track_status_t status_o;
    nco_cmd_t nco_cmd_o;
    assign cfg_i = track_cfg_t'(u_gates.u_track.cfg_i);
    assign sum_o = coh_sum_t'(u_gates.u_track.sum_o);
    assign status_o = track_status_t'(u_gates.u_track.status_o);
    assign nco_cmd_o = nco_cmd_t'(u_gates.u_track.nco_cmd_o);
  end

  if (1) begin : u_cn0
    cn0_status_t cn0_o;
    assign cn0_o = cn0_status_t'(u_gates.u_cn0.cn0_o);
  end

  if (1) begin : u_holdover
    holdover_status_t status_o;
    assign status_o = holdover_status_t'(u_gates.u_holdover.status_o);
  end

  if (1) begin : u_sequencer
    seq_cfg_t cfg_i;
    assign cfg_i = seq_cfg_t'(u_gates.u_sequencer.cfg_i);
  end

  if (1) begin : u_output
    seq_state_e seq_state_i;
    logic pps_reject_o;
    logic pps_missing_o;
    logic record_drop_o;
    logic [7:0] fifo_level_o;
    assign seq_state_i = seq_state_e'(u_gates.u_output.seq_state_i);
    assign pps_reject_o = u_gates.u_output.pps_reject_o;
    assign pps_missing_o = u_gates.u_output.pps_missing_o;
    assign record_drop_o = u_gates.u_output.record_drop_o;
    assign fifo_level_o = u_gates.u_output.fifo_level_o;
  end

endmodule
