// Cover points of the top-level test plan

wire [2:0] cover_state = u_dut.u_output.seq_state_i;
wire cover_access = psel && penable && !pready;
wire cover_commit = cover_access && pwrite && paddr[11:2] == 10'h003 && pwdata[0] && pstrb[0];
wire cover_flags_read = psel && penable && pready && !pwrite && paddr[11:2] == 10'h005 && !pslverr;

// States
cp_state_idle: cover property (@(posedge clk) disable iff (!rst_n) cover_state == 3'd0);
cp_state_search: cover property (@(posedge clk) disable iff (!rst_n) cover_state == 3'd1);
cp_state_verify: cover property (@(posedge clk) disable iff (!rst_n) cover_state == 3'd2);
cp_state_fll: cover property (@(posedge clk) disable iff (!rst_n) cover_state == 3'd3);
cp_state_pll: cover property (@(posedge clk) disable iff (!rst_n) cover_state == 3'd4);
cp_state_holdover: cover property (@(posedge clk) disable iff (!rst_n) cover_state == 3'd5);
cp_state_reacquire: cover property (@(posedge clk) disable iff (!rst_n) cover_state == 3'd6);

// Transitions of the control page
`define MBT_MOVE(NAME, FROM, TO) \
  NAME: cover property (@(posedge clk) disable iff (!rst_n) \
                        cover_state == 3'd``FROM ##1 cover_state == 3'd``TO);

`MBT_MOVE(cp_idle_to_search, 0, 1)
`MBT_MOVE(cp_search_to_verify, 1, 2)
`MBT_MOVE(cp_verify_to_fll, 2, 3)
`MBT_MOVE(cp_verify_to_search, 2, 1)
`MBT_MOVE(cp_verify_to_reacquire, 2, 6)
`MBT_MOVE(cp_fll_to_pll, 3, 4)
`MBT_MOVE(cp_fll_to_holdover, 3, 5)
`MBT_MOVE(cp_fll_to_reacquire, 3, 6)
`MBT_MOVE(cp_fll_to_search, 3, 1)
`MBT_MOVE(cp_pll_to_fll, 4, 3)
`MBT_MOVE(cp_pll_to_holdover, 4, 5)
`MBT_MOVE(cp_pll_to_search, 4, 1)
`MBT_MOVE(cp_holdover_to_fll, 5, 3)
`MBT_MOVE(cp_holdover_to_reacquire, 5, 6)
`MBT_MOVE(cp_holdover_to_search, 5, 1)
`MBT_MOVE(cp_reacquire_to_verify, 6, 2)
`MBT_MOVE(cp_reacquire_to_search, 6, 1)
`MBT_MOVE(cp_search_to_idle, 1, 0)
`MBT_MOVE(cp_verify_to_idle, 2, 0)
`MBT_MOVE(cp_fll_to_idle, 3, 0)
`MBT_MOVE(cp_pll_to_idle, 4, 0)
`MBT_MOVE(cp_holdover_to_idle, 5, 0)
`MBT_MOVE(cp_reacquire_to_idle, 6, 0)
`undef MBT_MOVE

// VERIFY left in its first clock, with a VERIFY_TIMEOUT of 0
cp_verify_one_clock: cover property (@(posedge clk) disable iff (!rst_n)
    cover_state == 3'd1 ##1 cover_state == 3'd2 ##1 cover_state == 3'd1);

// Corner cases
cp_commit_at_update: cover property (@(posedge clk) disable iff (!rst_n)
    cover_commit && u_dut.u_track.sum_o.valid && cover_state == 3'd4);
cp_commit_at_result: cover property (@(posedge clk) disable iff (!rst_n)
    cover_commit && u_dut.u_meas.result_o.valid);
cp_commit_at_boundary: cover property (@(posedge clk) disable iff (!rst_n)
    cover_commit && u_dut.u_decim.set_o.valid);
cp_commit_refused: cover property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && pwrite && paddr[11:2] == 10'h003 && pslverr);
cp_clamp_in_pll: cover property (@(posedge clk) disable iff (!rst_n)
    u_dut.u_frontend.nco_status_o.clamp_hit && cover_state == 3'd4);
cp_third_order_lock: cover property (@(posedge clk) disable iff (!rst_n)
    u_dut.u_track.cfg_i.pll_third_order && u_dut.u_track.status_o.pll_locked && cover_state == 3'd4);
cp_third_order_handover: cover property (@(posedge clk) disable iff (!rst_n)
    u_dut.u_track.cfg_i.pll_third_order && !u_dut.u_track.status_o.handover_done &&
    cover_state == 3'd4);
cp_holdover_load: cover property (@(posedge clk) disable iff (!rst_n)
    !u_dut.u_holdover.status_o.loaded ##1 u_dut.u_holdover.status_o.loaded);
// Transfers take three clocks, so only the first one can reach its access
// phase within three clocks of the release
cp_first_access_commit: cover property (@(posedge clk) disable iff (!rst_n)
    $rose(rst_n) ##[1:3] cover_commit);
cp_fifo_full: cover property (@(posedge clk) disable iff (!rst_n)
    u_dut.u_output.fifo_level_o > 8'd125);
cp_record_drop: cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_output.record_drop_o);
cp_pps_reject: cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_output.pps_reject_o);
cp_pps_missing: cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_output.pps_missing_o);

// Saturation flags, as a FLAGS read shows them
`define MBT_FLAG(NAME, BIT) \
  NAME: cover property (@(posedge clk) disable iff (!rst_n) cover_flags_read && prdata[BIT]);

`MBT_FLAG(cp_flag_sat_cic_gain, 2)
`MBT_FLAG(cp_flag_sat_comp_fir, 3)
`MBT_FLAG(cp_flag_sat_halfband1, 4)
`MBT_FLAG(cp_flag_sat_halfband, 5)
`MBT_FLAG(cp_flag_sat_prog_fir, 6)
`MBT_FLAG(cp_flag_sat_agc, 7)
`MBT_FLAG(cp_flag_clamp_hit, 9)
`MBT_FLAG(cp_flag_integrator_sat, 11)
`MBT_FLAG(cp_flag_agc_gain_limit, 13)
`MBT_FLAG(cp_flag_record_drop, 16)
`MBT_FLAG(cp_flag_holdover_sat, 17)
`undef MBT_FLAG

// The mixer and the CIC comb rounding never saturate: the largest mixer
// product is exactly (2^17 - 1) * 2^17, and with a shift no larger than the
// host formula the last comb holds at most 2^26 - 512 plus a truncation error
// below 62 LSB (at R = 512), where the rounding flags only from 2^26 - 4. The
// comb check waits until a legal shift has been active for 100 clocks, since
// the commit accepts a larger one and the front end leaves it undetected.
wire [63:0] cover_ratio = 64'(u_dut.u_frontend.cfg_i.cic_ratio);
wire cover_shift_legal = u_dut.u_frontend.cfg_i.cic_shift <= 50 &&
    cover_ratio * cover_ratio * cover_ratio * cover_ratio * cover_ratio <=
    64'd1 << (50 - u_dut.u_frontend.cfg_i.cic_shift);

a_mixer_never_saturates: assert property (@(posedge clk) disable iff (!rst_n)
    !u_dut.u_frontend.sat_o.mixer && !(cover_flags_read && prdata[0]));
a_cic_comb_never_saturates: assert property (@(posedge clk) disable iff (!rst_n)
    cover_shift_legal [* 100] |-> !u_dut.u_frontend.sat_o.cic_comb);
