// Output unit: time of day, record assembly, record FIFO and stream
module mbt_output
  import mbt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 128,
    localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH) + 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            pps_i,
    input  logic          [    TICKS_W-1:0] period_i,
    input  logic          [    TICKS_W-1:0] window_i,
    input  logic                            rearm_i,
    input  logic                            seconds_load_i,
    input  logic          [  SECONDS_W-1:0] seconds_i,
    input  logic          [            2:0] enable_i,
    input  logic                            set_valid_i,
    input  logic          [SET_INDEX_W-1:0] set_index_i,
    input  meas_result_t                    meas_i,
    input  seq_state_e                      seq_state_i,
    input  acq_status_t                     acq_status_i,
    input  logic                            status_req_i,
    input  nco_status_t                     nco_status_i,
    input  agc_status_t                     agc_status_i,
    input  track_status_t                   track_status_i,
    input  cn0_db_t                         cn0_i,
    output logic                            m_axis_tvalid_o,
    input  logic                            m_axis_tready_i,
    output logic          [           63:0] m_axis_tdata_o,
    output logic                            m_axis_tlast_o,
    output timestamp_t                      time_o,
    output logic                            pps_accept_o,
    output logic                            pps_reject_o,
    output logic                            pps_missing_o,
    output logic                            record_drop_o,
    output logic          [    LEVEL_W-1:0] fifo_level_o
);

  `include "mbt_assert.svh"

  logic        admit_req;
  logic [ 3:0] admit_beats;
  logic        admit_ok;
  logic        wr_valid;
  logic [63:0] wr_data;
  logic        wr_last;
  logic        wr_ready;
  logic        rd_req;
  logic        rd_grant;
  logic        rd_valid;
  logic [63:0] rd_data;

  mbt_timestamp u_timestamp (
      .clk_i,
      .rst_ni,
      .pps_i,
      .period_i,
      .window_i,
      .rearm_i,
      .seconds_load_i,
      .seconds_i,
      .time_o,
      .pps_accept_o,
      .pps_reject_o,
      .pps_missing_o
  );

  mbt_record_builder u_builder (
      .clk_i,
      .rst_ni,
      .enable_i,
      .time_i       (time_o),
      .pps_reject_i (pps_reject_o),
      .set_valid_i,
      .set_index_i,
      .meas_i,
      .seq_state_i,
      .acq_status_i,
      .status_req_i,
      .nco_status_i,
      .agc_status_i,
      .track_status_i,
      .cn0_i,
      .admit_req_o  (admit_req),
      .admit_beats_o(admit_beats),
      .admit_ok_i   (admit_ok),
      .wr_valid_o   (wr_valid),
      .wr_data_o    (wr_data),
      .wr_last_o    (wr_last),
      .wr_ready_i   (wr_ready),
      .record_drop_o
  );

  mbt_record_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i,
      .rst_ni,
      .admit_req_i  (admit_req),
      .admit_beats_i(admit_beats),
      .admit_ok_o   (admit_ok),
      .wr_valid_i   (wr_valid),
      .wr_data_i    (wr_data),
      .wr_last_i    (wr_last),
      .wr_ready_o   (wr_ready),
      .rd_req_i     (rd_req),
      .rd_grant_o   (rd_grant),
      .rd_valid_o   (rd_valid),
      .rd_data_o    (rd_data),
      .level_o      (fifo_level_o)
  );

  mbt_axis_tx u_tx (
      .clk_i,
      .rst_ni,
      .rd_req_o  (rd_req),
      .rd_grant_i(rd_grant),
      .rd_valid_i(rd_valid),
      .rd_data_i (rd_data),
      .m_axis_tvalid_o,
      .m_axis_tready_i,
      .m_axis_tdata_o,
      .m_axis_tlast_o
  );

  `MBT_ASSERT(admit_needs_request_a, admit_ok |-> admit_req, clk_i, rst_ni)

endmodule
