// APB4 register file of the telemetry demodulator. Every transfer has one
// wait state: the access takes place in the first access clock from copies of
// the bus taken in the setup clock, and the response is registered into the
// second. Configuration lives in mbt_tlm_reg_config, and the time registers
// here act when written.
module mbt_tlm_regs
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
  import mbt_tlm_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Sequencer
    input tlm_state_e       state_i,
    input tlm_owner_e       owner_i,
    input tlm_cause_e       cause_i,
    input logic             settled_i,
    input logic       [8:0] sweep_index_i,
    input logic             lock_lost_i,

    // Unit status
    input nco_status_t       nco_status_i,
    input tlm_chain_flags_t  front_sat_i,
    input tlm_chain_sample_t chain_sample_i,
    input tlm_demod_status_t demod_status_i,
    input logic              symbol_boundary_i,
    input logic              steer_clamp_i,
    input logic              pps_i,

    // Output unit
    input  timestamp_t        time_i,
    input  logic       [15:0] symbol_level_i,
    input  logic       [15:0] record_level_i,
    input  logic              soft_sat_i,
    input  logic              pps_reject_i,
    input  logic              pps_missing_i,
    input  logic              symbol_drop_i,
    input  logic              record_drop_i,
    input  logic              packet_open_i,
    output logic              close_o,

    // Active configuration and control
    output tlm_front_cfg_t front_cfg_o,
    output tlm_demod_cfg_t demod_cfg_o,
    output tlm_seq_cfg_t   seq_cfg_o,
    output tlm_out_cfg_t   out_cfg_o,
    output logic           enable_o,
    output logic           flush_o,
    output nco_cmd_t       host_cmd_o,

    // Time, not shadowed
    output logic [  TICKS_W-1:0] pps_period_o,
    output logic [  TICKS_W-1:0] pps_window_o,
    output logic                 pps_rearm_o,
    output logic                 seconds_load_o,
    output logic [SECONDS_W-1:0] seconds_o,
    output logic                 status_req_o
);

  `include "mbt_assert.svh"

  // Bus copies. The master holds address, direction, data and strobes from
  // setup to the end of the access, so the access works on copies taken one
  // clock earlier. They have no reset because they must also follow a
  // transfer started during reset.
  logic        pwrite_q;
  logic [11:0] paddr_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;

  always_ff @(posedge clk_i) begin
    pwrite_q <= pwrite_i;
    paddr_q  <= paddr_i;
    pwdata_q <= pwdata_i;
    pstrb_q  <= pstrb_i;
  end

  logic [11:0] addr;
  logic [31:0] strobe_mask;
  logic [31:0] read_word;
  logic [31:0] write_word;
  logic        mapped;
  logic        read_only;
  logic [31:0] config_word;
  logic        config_hit;
  logic        access;
  logic        write_en;
  logic        read_en;
  logic        commit_request;
  logic        commit_ok;
  logic        commit_refused;
  logic        error;

  logic        pready_q;
  logic [31:0] prdata_q;
  logic        pslverr_q;

  logic        enable_q;
  logic        enable_rise;
  logic        live_pending;
  logic        restart_pending;
  logic [TLM_COMMIT_CHECKS-1:0] check_fail;
  logic        load_wait_q;
  logic        commit_load;
  nco_cmd_t    host_cmd_q;

  logic [TLM_FLAGS-1:0] flags_q;
  logic [TLM_FLAGS-1:0] flags_set;
  logic [TLM_FLAGS-1:0] flags_clear;
  logic                 pps_q;

  logic signed [15:0] esn0_q;
  logic [31:0] nco_freq_hi_q;
  logic [31:0] nco_rate_q;
  logic [31:0] time_ticks_q;
  logic [31:0] time_ticks_live;

  logic [  TICKS_W-1:0] pps_period_q;
  logic [  TICKS_W-1:0] pps_window_q;
  logic                 pps_rearm_q;
  logic                 seconds_load_q;
  logic [SECONDS_W-1:0] seconds_q;
  logic                 status_req_q;

  assign addr = {paddr_q[11:2], 2'b00};
  assign strobe_mask = {{8{pstrb_q[3]}}, {8{pstrb_q[2]}}, {8{pstrb_q[1]}}, {8{pstrb_q[0]}}};
  assign time_ticks_live = {1'b0, time_i.free_running, time_i.ticks};

  // -------------------------------------------------------------------------
  // Read mux
  // -------------------------------------------------------------------------
  always_comb begin
    read_word = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    if (config_hit) begin
      read_word = config_word;
    end else begin
      unique case (addr)
        TLM_ADDR_ID: begin
          read_word = TLM_ID_VALUE;
          read_only = 1'b1;
        end
        TLM_ADDR_VERSION: begin
          read_word = TLM_VERSION_VALUE;
          read_only = 1'b1;
        end
        TLM_ADDR_CONTROL: read_word[0] = enable_q;
        TLM_ADDR_COMMIT: read_word = '0;
        TLM_ADDR_STATUS: begin
          read_word[2:0]   = state_i;
          read_word[5:4]   = owner_i;
          read_word[8]     = demod_status_i.fll_converged;
          read_word[9]     = demod_status_i.handover_done;
          read_word[10]    = settled_i;
          read_word[11]    = demod_status_i.carrier_locked;
          read_word[12]    = demod_status_i.be_alarm;
          read_word[13]    = demod_status_i.timing_flag;
          read_word[14]    = live_pending;
          read_word[15]    = restart_pending;
          read_word[19:16] = cause_i;
          read_word[31:23] = sweep_index_i;
          read_only        = 1'b1;
        end
        TLM_ADDR_FLAGS: read_word[TLM_FLAGS-1:0] = flags_q;
        TLM_ADDR_AGC_STATUS: begin
          read_word[15:0] = demod_status_i.agc_gain;
          read_only       = 1'b1;
        end
        TLM_ADDR_LOCK_STATUS: begin
          read_word = {esn0_q, demod_status_i.lock_metric};
          read_only = 1'b1;
        end
        TLM_ADDR_NCO_FREQ_LO: begin
          read_word = nco_status_i.freq[31:0];
          read_only = 1'b1;
        end
        TLM_ADDR_NCO_FREQ_HI: begin
          read_word = nco_freq_hi_q;
          read_only = 1'b1;
        end
        TLM_ADDR_NCO_RATE: begin
          read_word = nco_rate_q;
          read_only = 1'b1;
        end
        TLM_ADDR_RATE_OFFSET: begin
          read_word = demod_status_i.rate_offset;
          read_only = 1'b1;
        end
        TLM_ADDR_BE_STATUS: begin
          read_word[15:0] = demod_status_i.be_error;
          read_only       = 1'b1;
        end
        TLM_ADDR_FIFO_LEVEL: begin
          read_word = {record_level_i, symbol_level_i};
          read_only = 1'b1;
        end
        TLM_ADDR_TIME_SECONDS: begin
          read_word = time_i.seconds;
          read_only = 1'b1;
        end
        TLM_ADDR_TIME_TICKS: begin
          read_word = time_ticks_q;
          read_only = 1'b1;
        end
        TLM_ADDR_SHADOW_CHECK: begin
          read_word[TLM_COMMIT_CHECKS-1:0] = check_fail;
          read_only                        = 1'b1;
        end
        TLM_ADDR_PPS_PERIOD: read_word[TICKS_W-1:0] = pps_period_q;
        TLM_ADDR_PPS_WINDOW: read_word[TICKS_W-1:0] = pps_window_q;
        TLM_ADDR_PPS_REARM: read_word = '0;
        TLM_ADDR_SECONDS: read_word = '0;
        TLM_ADDR_STATUS_REQUEST: read_word = '0;
        default: mapped = 1'b0;
      endcase
    end
  end

  // Bytes without a strobe keep the value that is there now
  assign write_word = (read_word & ~strobe_mask) | (pwdata_q & strobe_mask);

  // -------------------------------------------------------------------------
  // Transfer control
  // -------------------------------------------------------------------------
  assign access = psel_i && penable_i && !pready_q;
  assign commit_request = access && pwrite_q && addr == TLM_ADDR_COMMIT && pstrb_q[0] &&
      pwdata_q[0];
  assign error = !mapped || (pwrite_q && read_only) || commit_refused;
  assign write_en = access && pwrite_q && mapped && !read_only;
  assign read_en = access && !pwrite_q && mapped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= access;
      prdata_q  <= (read_en && !error) ? read_word : '0;
      pslverr_q <= access && error;
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // -------------------------------------------------------------------------
  // Configuration sets
  // -------------------------------------------------------------------------
  mbt_tlm_reg_config u_config (
      .clk_i,
      .rst_ni,
      .write_en_i       (write_en),
      .strobed_i        (pstrb_q != '0),
      .addr_i           (addr),
      .write_word_i     (write_word),
      .read_word_o      (config_word),
      .hit_o            (config_hit),
      .commit_request_i (commit_request),
      .restart_request_i(pstrb_q[0] && pwdata_q[1]),
      .check_fail_o     (check_fail),
      .commit_ok_o      (commit_ok),
      .commit_refused_o (commit_refused),
      .live_pending_o   (live_pending),
      .restart_pending_o(restart_pending),
      .symbol_boundary_i,
      .idle_i           (state_i == TLM_IDLE),
      .packet_open_i,
      .close_o,
      .front_cfg_o,
      .demod_cfg_o,
      .seq_cfg_o,
      .out_cfg_o,
      .flush_o
  );

  // -------------------------------------------------------------------------
  // Control and host NCO values
  // -------------------------------------------------------------------------
  assign enable_rise = write_en && addr == TLM_ADDR_CONTROL && pstrb_q[0] && pwdata_q[0] &&
      !enable_q;

  // A COMMIT in IDLE loads the NCO from the active nominal values once its set
  // is active, as in the receiver. A restart commit can wait up to 18 clocks
  // for the open packet, and the load waits with it.
  assign commit_load = load_wait_q && !live_pending && !commit_ok && state_i == TLM_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= 1'b0;
      load_wait_q <= 1'b0;
      host_cmd_q  <= '0;
    end else begin
      if (write_en && addr == TLM_ADDR_CONTROL && pstrb_q[0]) begin
        enable_q <= pwdata_q[0];
      end

      if (commit_ok && state_i == TLM_IDLE) begin
        load_wait_q <= 1'b1;
      end else if (commit_load || state_i != TLM_IDLE) begin
        load_wait_q <= 1'b0;
      end

      host_cmd_q      <= '0;
      host_cmd_q.mode <= NCO_LOAD;
      if (commit_load || (enable_rise && state_i == TLM_IDLE)) begin
        host_cmd_q.valid   <= 1'b1;
        host_cmd_q.freq_en <= 1'b1;
        host_cmd_q.rate_en <= 1'b1;
        host_cmd_q.freq    <= seq_cfg_o.nominal;
        host_cmd_q.rate    <= seq_cfg_o.nominal_rate;
      end
    end
  end

  assign enable_o   = enable_q;
  assign host_cmd_o = host_cmd_q;

  // -------------------------------------------------------------------------
  // Time registers
  // -------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_period_q   <= TLM_RESET_PPS_PERIOD;
      pps_window_q   <= TLM_RESET_PPS_WINDOW;
      pps_rearm_q    <= 1'b0;
      seconds_load_q <= 1'b0;
      seconds_q      <= '0;
      status_req_q   <= 1'b0;
    end else begin
      if (write_en && addr == TLM_ADDR_PPS_PERIOD) begin
        pps_period_q <= write_word[TICKS_W-1:0];
      end
      if (write_en && addr == TLM_ADDR_PPS_WINDOW) begin
        pps_window_q <= write_word[TICKS_W-1:0];
      end
      pps_rearm_q    <= write_en && addr == TLM_ADDR_PPS_REARM && pstrb_q[0] && pwdata_q[0];
      seconds_load_q <= write_en && addr == TLM_ADDR_SECONDS && pstrb_q != '0;
      status_req_q   <= write_en && addr == TLM_ADDR_STATUS_REQUEST && pstrb_q[0] && pwdata_q[0];
      if (write_en && addr == TLM_ADDR_SECONDS) begin
        seconds_q <= write_word;
      end
    end
  end

  assign pps_period_o   = pps_period_q;
  assign pps_window_o   = pps_window_q;
  assign pps_rearm_o    = pps_rearm_q;
  assign seconds_load_o = seconds_load_q;
  assign seconds_o      = seconds_q;
  assign status_req_o   = status_req_q;

  // -------------------------------------------------------------------------
  // Sticky flags
  // -------------------------------------------------------------------------
  always_comb begin
    flags_set = '0;
    flags_set[5:0] = front_sat_i | (chain_sample_i.valid ? chain_sample_i.flags : '0);
    flags_set[TLM_FLAG_SAT_DEMOD] = demod_status_i.sat;
    flags_set[TLM_FLAG_SAT_SOFT] = soft_sat_i;
    flags_set[TLM_FLAG_VALID_GAP] = nco_status_i.valid_gap;
    flags_set[TLM_FLAG_CLAMP_HIT] = nco_status_i.clamp_hit || steer_clamp_i;
    flags_set[TLM_FLAG_COMMIT_REFUSED] = commit_refused;
    flags_set[TLM_FLAG_TIMING_FLAG] = demod_status_i.timing_flag;
    flags_set[TLM_FLAG_TIMING_SAT] = demod_status_i.timing_sat;
    flags_set[TLM_FLAG_LOOP_SAT] = demod_status_i.loop_sat;
    flags_set[TLM_FLAG_AGC_GAIN_LIMIT] = demod_status_i.agc_limit;
    flags_set[TLM_FLAG_BE_ALARM] = demod_status_i.be_alarm;
    flags_set[TLM_FLAG_SYMBOL_SLIP] = demod_status_i.symbol_slip;
    flags_set[TLM_FLAG_LOCK_LOST] = lock_lost_i;
    flags_set[TLM_FLAG_PPS] = pps_i && !pps_q;
    flags_set[TLM_FLAG_PPS_REJECT] = pps_reject_i;
    flags_set[TLM_FLAG_PPS_MISSING] = pps_missing_i;
    flags_set[TLM_FLAG_SYMBOL_DROP] = symbol_drop_i;
    flags_set[TLM_FLAG_RECORD_DROP] = record_drop_i;
    flags_clear = (write_en && addr == TLM_ADDR_FLAGS) ?
        pwdata_q[TLM_FLAGS-1:0] & strobe_mask[TLM_FLAGS-1:0] : '0;
  end

  // The PPS sample resets high, as in the timestamp unit, so no edge is
  // flagged before the input has been low since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      pps_q   <= 1'b1;
    end else begin
      flags_q <= (flags_q & ~flags_clear) | flags_set;
      pps_q   <= pps_i;
    end
  end

  // -------------------------------------------------------------------------
  // Held and captured status
  // -------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      esn0_q        <= '0;
      nco_freq_hi_q <= '0;
      nco_rate_q    <= '0;
      time_ticks_q  <= '0;
    end else begin
      if (demod_status_i.esn0_valid) begin
        esn0_q <= demod_status_i.esn0_db;
      end
      if (read_en && addr == TLM_ADDR_NCO_FREQ_LO) begin
        nco_freq_hi_q <= nco_status_i.freq[63:32];
        nco_rate_q    <= nco_status_i.rate;
      end
      if (read_en && addr == TLM_ADDR_TIME_SECONDS) begin
        time_ticks_q <= time_ticks_live;
      end
    end
  end

  // The loop states and the handover and lock inputs of the sequencer are
  // not shown in registers
  logic unused_status;
  assign unused_status = ^{
    demod_status_i.timing_settled,
    demod_status_i.lock_confirmed,
    demod_status_i.loop_freq,
    demod_status_i.loop_rate,
    chain_sample_i.data
  };

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  `MBT_ASSERT(apb_setup_then_access_a, (psel_i && !penable_i) |=> (psel_i && penable_i), clk_i,
              rst_ni)
  `MBT_ASSERT(apb_enable_needs_select_a, penable_i |-> psel_i, clk_i, rst_ni)
  `MBT_ASSERT(
      apb_access_uses_copy_a,
      access |-> (pwrite_i == pwrite_q && paddr_i == paddr_q && (!pwrite_i || (pwdata_i == pwdata_q && pstrb_i == pstrb_q))),
      clk_i, rst_ni)
  `MBT_ASSERT(apb_one_wait_a, (psel_i && penable_i && !pready_o) |=> pready_o, clk_i, rst_ni)
  `MBT_ASSERT(apb_ready_in_access_a, pready_o |-> (psel_i && penable_i), clk_i, rst_ni)
  `MBT_ASSERT(apb_quiet_outputs_a, !pready_o |-> (prdata_o == '0 && !pslverr_o), clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(apb_ready_known_a, pready_o, clk_i, rst_ni)
  `MBT_ASSERT(host_load_only_idle_a, host_cmd_q.valid |-> $past(state_i == TLM_IDLE), clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // A COMMIT load meets the limits and the nominal values of its own COMMIT,
  // taken from the shadow set in the access clock
  freq_t committed_lo_q;
  freq_t committed_hi_q;
  freq_t committed_nominal_q;
  rate_t committed_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_lo_q      <= '0;
      committed_hi_q      <= '0;
      committed_nominal_q <= '0;
      committed_rate_q    <= '0;
    end else if (commit_ok) begin
      committed_lo_q      <= u_config.shadow_q.front.limit_lo;
      committed_hi_q      <= u_config.shadow_q.front.limit_hi;
      committed_nominal_q <= u_config.shadow_q.seq.nominal;
      committed_rate_q    <= u_config.shadow_q.seq.nominal_rate;
    end
  end

  `MBT_ASSERT(commit_load_limits_a, host_cmd_q.valid && $past(commit_load) |->
              front_cfg_o.limit_lo == committed_lo_q && front_cfg_o.limit_hi == committed_hi_q &&
              host_cmd_q.freq == committed_nominal_q && host_cmd_q.rate == committed_rate_q,
              clk_i, rst_ni)
`endif

  // W1C: a flag is only lost by a clear of that bit without a set
  for (genvar i = 0; i < TLM_FLAGS; i++) begin : g_flag_checks
    `MBT_ASSERT(flag_set_wins_a, flags_set[i] |=> flags_q[i], clk_i, rst_ni)
    `MBT_ASSERT(flag_kept_a, (flags_q[i] && !flags_clear[i]) |=> flags_q[i], clk_i, rst_ni)
    `MBT_ASSERT(flag_cleared_a, (flags_clear[i] && !flags_set[i]) |=> !flags_q[i], clk_i, rst_ni)
  end

endmodule
