// Shadow, pending and active configuration sets of the telemetry demodulator.
// A COMMIT that passes the checks copies the shadow set to the pending set.
// Live fields move on to the active set at the next symbol boundary, or at
// once in IDLE. A restart commit first raises close to the output unit and is
// applied whole, with a flush pulse, once no symbol packet is open.
module mbt_tlm_reg_config
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
  import mbt_tlm_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic        write_en_i,
    input  logic        strobed_i,
    input  logic [11:0] addr_i,
    input  logic [31:0] write_word_i,
    output logic [31:0] read_word_o,
    output logic        hit_o,

    // COMMIT
    input  logic                         commit_request_i,
    input  logic                         restart_request_i,
    output logic [TLM_COMMIT_CHECKS-1:0] check_fail_o,
    output logic                         commit_ok_o,
    output logic                         commit_refused_o,
    output logic                         live_pending_o,
    output logic                         restart_pending_o,

    // Boundaries and the output unit's handshake
    input  logic symbol_boundary_i,
    input  logic idle_i,
    input  logic packet_open_i,
    output logic close_o,

    // Active set
    output tlm_front_cfg_t front_cfg_o,
    output tlm_demod_cfg_t demod_cfg_o,
    output tlm_seq_cfg_t   seq_cfg_o,
    output tlm_out_cfg_t   out_cfg_o,
    output logic           flush_o
);

  `include "mbt_assert.svh"

  localparam int unsigned TAP_INDEX_W = 6;

  typedef struct packed {
    tlm_front_cfg_t front;
    tlm_demod_cfg_t demod;
    tlm_seq_cfg_t   seq;
    tlm_out_cfg_t   out;
  } config_t;

  function automatic config_t config_reset();
    config_t value;
    value                               = '0;
    value.front.cic_ratio               = TLM_RESET_CIC_RATIO;
    value.front.cic_shift               = TLM_RESET_CIC_SHIFT;
    value.front.cic_gain                = TLM_RESET_CIC_GAIN;
    value.front.limit_lo                = {1'b1, {(FREQ_W - 1) {1'b0}}};
    value.front.limit_hi                = {1'b0, {(FREQ_W - 1) {1'b1}}};
    value.demod.filter.mf_coef[MF_UNIQUE-1] = TLM_RESET_MF_CENTRE;
    value.demod.timing.step             = TLM_RESET_STEP;
    value.demod.timing.step_recip       = TLM_RESET_STEP_RECIP;
    value.demod.timing.kp               = TLM_RESET_KP;
    value.demod.timing.ki               = TLM_RESET_KI;
    value.demod.agc.target              = TLM_RESET_AGC_TARGET;
    value.demod.carrier.conv_dwell      = TLM_RESET_CONV_DWELL;
    value.demod.carrier.alarm_thresh    = TLM_RESET_ALARM_THRESH;
    value.demod.carrier.alarm_dwell     = TLM_RESET_ALARM_DWELL;
    value.demod.carrier.symbol_clocks   = TLM_RESET_SYMBOL_CLOCKS;
    value.demod.carrier.be_clocks       = TLM_RESET_BE_CLOCKS;
    value.seq.fll_timeout               = TLM_RESET_FLL_TIMEOUT;
    value.seq.timing_settle             = TLM_RESET_TIMING_SETTLE;
    value.seq.lock_timeout              = TLM_RESET_LOCK_TIMEOUT;
    value.seq.hold_timeout              = TLM_RESET_HOLD_TIMEOUT;
    value.out.packet_symbols            = TLM_RESET_PACKET_SYMBOLS;
    value.out.symbol_enable             = 1'b1;
    value.out.status_enable             = 1'b1;
    value.out.event_enable              = 1'b1;
    return value;
  endfunction

  config_t shadow_q, shadow_d;
  config_t pending_q;
  config_t active_q;
  config_t live_next;
  logic pending_valid_q;
  logic restart_wait_q;
  logic restart_dirty_q;
  logic flush_q;

  logic [TLM_COMMIT_CHECKS-1:0] check_fail;
  logic commit_ok;
  logic commit_refused;
  logic restart_commit;
  logic restart_hit;
  logic apply_restart;
  logic apply_live;

  // -------------------------------------------------------------------------
  // Address decode
  // -------------------------------------------------------------------------
  logic [TAP_INDEX_W-1:0] tap_index;
  logic tap_in_range;
  logic mf_hit;
  logic be_re_hit;
  logic be_im_hit;

  assign tap_index = addr_i[7:2];
  assign tap_in_range = addr_i[7:2] < TAP_INDEX_W'(MF_UNIQUE) && addr_i[1:0] == 2'b00;
  assign mf_hit = addr_i[11:8] == TLM_ADDR_MF_COEF[11:8] && tap_in_range;
  assign be_re_hit = addr_i[11:8] == TLM_ADDR_BE_RE[11:8] && tap_in_range;
  assign be_im_hit = addr_i[11:8] == TLM_ADDR_BE_IM[11:8] && tap_in_range;

  // -------------------------------------------------------------------------
  // Shadow read
  // -------------------------------------------------------------------------
  always_comb begin
    read_word_o = '0;
    hit_o       = 1'b1;
    if (mf_hit) begin
      read_word_o[COEF_W-1:0] = shadow_q.demod.filter.mf_coef[tap_index];
    end else if (be_re_hit) begin
      read_word_o[COEF_W-1:0] = shadow_q.demod.filter.be_re[tap_index];
    end else if (be_im_hit) begin
      read_word_o[COEF_W-1:0] = shadow_q.demod.filter.be_im[tap_index];
    end else begin
      unique case (addr_i)
        TLM_ADDR_FE_CIC: begin
          read_word_o[CIC_RATIO_W-1:0] = shadow_q.front.cic_ratio;
          read_word_o[21:16]           = shadow_q.front.cic_shift;
        end
        TLM_ADDR_FE_CIC_GAIN: read_word_o[GAIN_W-1:0] = shadow_q.front.cic_gain;
        TLM_ADDR_FE_CHAIN: begin
          read_word_o[CHANNEL_W-1:0] = shadow_q.front.channel;
          read_word_o[10:8]          = shadow_q.front.hb_count;
        end
        TLM_ADDR_FE_PHASE: read_word_o[PHASE_WORD_W-1:0] = shadow_q.front.phase_word;
        TLM_ADDR_FE_FMIN_LO: read_word_o = shadow_q.front.limit_lo[31:0];
        TLM_ADDR_FE_FMIN_HI: read_word_o = shadow_q.front.limit_lo[63:32];
        TLM_ADDR_FE_FMAX_LO: read_word_o = shadow_q.front.limit_hi[31:0];
        TLM_ADDR_FE_FMAX_HI: read_word_o = shadow_q.front.limit_hi[63:32];
        TLM_ADDR_AGC_TARGET: begin
          read_word_o[15:0]  = shadow_q.demod.agc.target;
          read_word_o[19:16] = shadow_q.demod.agc.block_log2;
          read_word_o[23:20] = shadow_q.demod.agc.loop_shift;
        end
        TLM_ADDR_AGC_GAIN_CFG: begin
          read_word_o = {shadow_q.demod.agc.gain_max, shadow_q.demod.agc.gain_init};
        end
        TLM_ADDR_TIM_STEP: read_word_o = shadow_q.demod.timing.step;
        TLM_ADDR_TIM_STEP_RECIP: read_word_o[23:0] = shadow_q.demod.timing.step_recip;
        TLM_ADDR_TIM_KP: read_word_o = shadow_q.demod.timing.kp;
        TLM_ADDR_TIM_KI: read_word_o = shadow_q.demod.timing.ki;
        TLM_ADDR_TIM_INT_LIMIT: read_word_o[23:0] = shadow_q.demod.timing.int_limit;
        TLM_ADDR_TIM_INT_FLAG: read_word_o[23:0] = shadow_q.demod.timing.int_flag;
        TLM_ADDR_TIM_PROP_LIMIT: read_word_o[23:0] = shadow_q.demod.timing.prop_limit;
        TLM_ADDR_CAR_MOD: read_word_o[0] = shadow_q.demod.carrier.modulation;
        TLM_ADDR_CAR_FLL_C1: read_word_o = shadow_q.demod.carrier.fll_c1;
        TLM_ADDR_CAR_FLL_C2: read_word_o = shadow_q.demod.carrier.fll_c2;
        TLM_ADDR_CAR_COSTAS_C1: read_word_o = shadow_q.demod.carrier.costas_c1;
        TLM_ADDR_CAR_COSTAS_C2: read_word_o = shadow_q.demod.carrier.costas_c2;
        TLM_ADDR_CAR_COSTAS_C3: read_word_o = shadow_q.demod.carrier.costas_c3;
        TLM_ADDR_CAR_LOOP: begin
          read_word_o[0]     = shadow_q.demod.carrier.third_order;
          read_word_o[7:4]   = shadow_q.demod.carrier.fll_avg_shift;
          read_word_o[31:16] = shadow_q.demod.carrier.handover_updates;
        end
        TLM_ADDR_CAR_CONV: begin
          read_word_o = {shadow_q.demod.carrier.conv_dwell, shadow_q.demod.carrier.conv_thresh};
        end
        TLM_ADDR_CAR_ALARM: begin
          read_word_o = {shadow_q.demod.carrier.alarm_dwell, shadow_q.demod.carrier.alarm_thresh};
        end
        TLM_ADDR_CAR_SYMBOL_CLOCKS: read_word_o[19:0] = shadow_q.demod.carrier.symbol_clocks;
        TLM_ADDR_CAR_BE_CLOCKS: read_word_o[19:0] = shadow_q.demod.carrier.be_clocks;
        TLM_ADDR_CAR_BE_BLOCK: read_word_o[3:0] = shadow_q.demod.filter.be_block_log2;
        TLM_ADDR_LOCK_THRESH: begin
          read_word_o = {shadow_q.demod.lock.unlock_thresh, shadow_q.demod.lock.lock_thresh};
        end
        TLM_ADDR_LOCK_DWELL: begin
          read_word_o = {shadow_q.demod.lock.unlock_dwell, shadow_q.demod.lock.lock_dwell};
        end
        TLM_ADDR_LOCK_AVG: begin
          read_word_o[3:0] = shadow_q.demod.lock.avg_shift;
          read_word_o[7:4] = shadow_q.demod.lock.esn0_block_log2;
        end
        TLM_ADDR_SEQ_NOMINAL_LO: read_word_o = shadow_q.seq.nominal[31:0];
        TLM_ADDR_SEQ_NOMINAL_HI: read_word_o = shadow_q.seq.nominal[63:32];
        TLM_ADDR_SEQ_NOMINAL_RATE: read_word_o = shadow_q.seq.nominal_rate;
        TLM_ADDR_SEQ_SWEEP_STEP: read_word_o = shadow_q.seq.sweep_step;
        TLM_ADDR_SEQ_SWEEP: read_word_o[7:0] = shadow_q.seq.sweep_steps;
        TLM_ADDR_SEQ_PULL_IN: begin
          read_word_o = {shadow_q.seq.timing_settle, shadow_q.seq.fll_timeout};
        end
        TLM_ADDR_SEQ_TIMEOUT: begin
          read_word_o = {shadow_q.seq.hold_timeout, shadow_q.seq.lock_timeout};
        end
        TLM_ADDR_OUT_PACKET: begin
          read_word_o[PACKET_COUNT_W-1:0] = shadow_q.out.packet_symbols;
          read_word_o[19:16]              = shadow_q.out.soft_shift;
          read_word_o[24]                 = shadow_q.out.symbol_enable;
          read_word_o[25]                 = shadow_q.out.status_enable;
          read_word_o[26]                 = shadow_q.out.event_enable;
        end
        TLM_ADDR_OUT_STATUS_INTERVAL: read_word_o = shadow_q.out.status_interval;
        default: hit_o = 1'b0;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Shadow write
  // -------------------------------------------------------------------------
  always_comb begin
    shadow_d = shadow_q;
    if (write_en_i && mf_hit) begin
      shadow_d.demod.filter.mf_coef[tap_index] = write_word_i[COEF_W-1:0];
    end else if (write_en_i && be_re_hit) begin
      shadow_d.demod.filter.be_re[tap_index] = write_word_i[COEF_W-1:0];
    end else if (write_en_i && be_im_hit) begin
      shadow_d.demod.filter.be_im[tap_index] = write_word_i[COEF_W-1:0];
    end else if (write_en_i) begin
      unique case (addr_i)
        TLM_ADDR_FE_CIC: begin
          shadow_d.front.cic_ratio = write_word_i[CIC_RATIO_W-1:0];
          shadow_d.front.cic_shift = write_word_i[21:16];
        end
        TLM_ADDR_FE_CIC_GAIN: shadow_d.front.cic_gain = write_word_i[GAIN_W-1:0];
        TLM_ADDR_FE_CHAIN: begin
          shadow_d.front.channel  = write_word_i[CHANNEL_W-1:0];
          shadow_d.front.hb_count = write_word_i[10:8];
        end
        TLM_ADDR_FE_PHASE: shadow_d.front.phase_word = write_word_i[PHASE_WORD_W-1:0];
        TLM_ADDR_FE_FMIN_LO: shadow_d.front.limit_lo[31:0] = write_word_i;
        TLM_ADDR_FE_FMIN_HI: shadow_d.front.limit_lo[63:32] = write_word_i;
        TLM_ADDR_FE_FMAX_LO: shadow_d.front.limit_hi[31:0] = write_word_i;
        TLM_ADDR_FE_FMAX_HI: shadow_d.front.limit_hi[63:32] = write_word_i;
        TLM_ADDR_AGC_TARGET: begin
          shadow_d.demod.agc.target     = write_word_i[15:0];
          shadow_d.demod.agc.block_log2 = write_word_i[19:16];
          shadow_d.demod.agc.loop_shift = write_word_i[23:20];
        end
        TLM_ADDR_AGC_GAIN_CFG: begin
          shadow_d.demod.agc.gain_init = write_word_i[15:0];
          shadow_d.demod.agc.gain_max  = write_word_i[31:16];
        end
        TLM_ADDR_TIM_STEP: shadow_d.demod.timing.step = write_word_i;
        TLM_ADDR_TIM_STEP_RECIP: shadow_d.demod.timing.step_recip = write_word_i[23:0];
        TLM_ADDR_TIM_KP: shadow_d.demod.timing.kp = write_word_i;
        TLM_ADDR_TIM_KI: shadow_d.demod.timing.ki = write_word_i;
        TLM_ADDR_TIM_INT_LIMIT: shadow_d.demod.timing.int_limit = write_word_i[23:0];
        TLM_ADDR_TIM_INT_FLAG: shadow_d.demod.timing.int_flag = write_word_i[23:0];
        TLM_ADDR_TIM_PROP_LIMIT: shadow_d.demod.timing.prop_limit = write_word_i[23:0];
        TLM_ADDR_CAR_MOD: shadow_d.demod.carrier.modulation = tlm_mod_e'(write_word_i[0]);
        TLM_ADDR_CAR_FLL_C1: shadow_d.demod.carrier.fll_c1 = write_word_i;
        TLM_ADDR_CAR_FLL_C2: shadow_d.demod.carrier.fll_c2 = write_word_i;
        TLM_ADDR_CAR_COSTAS_C1: shadow_d.demod.carrier.costas_c1 = write_word_i;
        TLM_ADDR_CAR_COSTAS_C2: shadow_d.demod.carrier.costas_c2 = write_word_i;
        TLM_ADDR_CAR_COSTAS_C3: shadow_d.demod.carrier.costas_c3 = write_word_i;
        TLM_ADDR_CAR_LOOP: begin
          shadow_d.demod.carrier.third_order      = write_word_i[0];
          shadow_d.demod.carrier.fll_avg_shift    = write_word_i[7:4];
          shadow_d.demod.carrier.handover_updates = write_word_i[31:16];
        end
        TLM_ADDR_CAR_CONV: begin
          shadow_d.demod.carrier.conv_thresh = write_word_i[15:0];
          shadow_d.demod.carrier.conv_dwell  = write_word_i[31:16];
        end
        TLM_ADDR_CAR_ALARM: begin
          shadow_d.demod.carrier.alarm_thresh = write_word_i[15:0];
          shadow_d.demod.carrier.alarm_dwell  = write_word_i[31:16];
        end
        TLM_ADDR_CAR_SYMBOL_CLOCKS: shadow_d.demod.carrier.symbol_clocks = write_word_i[19:0];
        TLM_ADDR_CAR_BE_CLOCKS: shadow_d.demod.carrier.be_clocks = write_word_i[19:0];
        TLM_ADDR_CAR_BE_BLOCK: shadow_d.demod.filter.be_block_log2 = write_word_i[3:0];
        TLM_ADDR_LOCK_THRESH: begin
          shadow_d.demod.lock.lock_thresh   = write_word_i[15:0];
          shadow_d.demod.lock.unlock_thresh = write_word_i[31:16];
        end
        TLM_ADDR_LOCK_DWELL: begin
          shadow_d.demod.lock.lock_dwell   = write_word_i[15:0];
          shadow_d.demod.lock.unlock_dwell = write_word_i[31:16];
        end
        TLM_ADDR_LOCK_AVG: begin
          shadow_d.demod.lock.avg_shift       = write_word_i[3:0];
          shadow_d.demod.lock.esn0_block_log2 = write_word_i[7:4];
        end
        TLM_ADDR_SEQ_NOMINAL_LO: shadow_d.seq.nominal[31:0] = write_word_i;
        TLM_ADDR_SEQ_NOMINAL_HI: shadow_d.seq.nominal[63:32] = write_word_i;
        TLM_ADDR_SEQ_NOMINAL_RATE: shadow_d.seq.nominal_rate = write_word_i;
        TLM_ADDR_SEQ_SWEEP_STEP: shadow_d.seq.sweep_step = write_word_i;
        TLM_ADDR_SEQ_SWEEP: shadow_d.seq.sweep_steps = write_word_i[7:0];
        TLM_ADDR_SEQ_PULL_IN: begin
          shadow_d.seq.fll_timeout   = write_word_i[15:0];
          shadow_d.seq.timing_settle = write_word_i[31:16];
        end
        TLM_ADDR_SEQ_TIMEOUT: begin
          shadow_d.seq.lock_timeout = write_word_i[15:0];
          shadow_d.seq.hold_timeout = write_word_i[31:16];
        end
        TLM_ADDR_OUT_PACKET: begin
          shadow_d.out.packet_symbols = write_word_i[PACKET_COUNT_W-1:0];
          shadow_d.out.soft_shift     = write_word_i[19:16];
          shadow_d.out.symbol_enable  = write_word_i[24];
          shadow_d.out.status_enable  = write_word_i[25];
          shadow_d.out.event_enable   = write_word_i[26];
        end
        TLM_ADDR_OUT_STATUS_INTERVAL: shadow_d.out.status_interval = write_word_i;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= config_reset();
    end else begin
      shadow_q <= shadow_d;
    end
  end

  // -------------------------------------------------------------------------
  // Commit checks
  // -------------------------------------------------------------------------
  mbt_tlm_commit_check u_check (
      .clk_i,
      .rst_ni,
      .front_i(shadow_q.front),
      .demod_i(shadow_q.demod),
      .seq_i  (shadow_q.seq),
      .out_i  (shadow_q.out),
      .fail_o (check_fail)
  );

  assign commit_ok = commit_request_i && check_fail == '0;
  assign commit_refused = commit_request_i && check_fail != '0;
  assign restart_commit = commit_ok && (restart_dirty_q || restart_request_i);

  assign restart_hit = mf_hit || be_re_hit || be_im_hit || addr_i == TLM_ADDR_FE_CIC ||
      addr_i == TLM_ADDR_FE_CIC_GAIN || addr_i == TLM_ADDR_FE_CHAIN ||
      addr_i == TLM_ADDR_TIM_STEP || addr_i == TLM_ADDR_TIM_STEP_RECIP ||
      addr_i == TLM_ADDR_CAR_MOD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_dirty_q <= 1'b0;
    end else if (commit_ok) begin
      restart_dirty_q <= 1'b0;
    end else if (write_en_i && strobed_i && restart_hit) begin
      restart_dirty_q <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Pending and active sets
  // -------------------------------------------------------------------------
  // A restart waits for the open packet to close. It is not applied in a
  // commit clock, so the set that it applies is never the one being replaced.
  assign apply_restart = restart_wait_q && !packet_open_i && !commit_ok;
  assign apply_live = pending_valid_q && !restart_wait_q && (symbol_boundary_i || idle_i);

  // The pending set with the restart fields of the active set kept
  always_comb begin
    live_next                          = pending_q;
    live_next.front.channel            = active_q.front.channel;
    live_next.front.cic_ratio          = active_q.front.cic_ratio;
    live_next.front.cic_shift          = active_q.front.cic_shift;
    live_next.front.cic_gain           = active_q.front.cic_gain;
    live_next.front.hb_count           = active_q.front.hb_count;
    live_next.demod.filter.mf_coef     = active_q.demod.filter.mf_coef;
    live_next.demod.filter.be_re       = active_q.demod.filter.be_re;
    live_next.demod.filter.be_im       = active_q.demod.filter.be_im;
    live_next.demod.timing.step        = active_q.demod.timing.step;
    live_next.demod.timing.step_recip  = active_q.demod.timing.step_recip;
    live_next.demod.carrier.modulation = active_q.demod.carrier.modulation;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= config_reset();
      pending_valid_q <= 1'b0;
      restart_wait_q  <= 1'b0;
      active_q        <= config_reset();
      flush_q         <= 1'b0;
    end else begin
      flush_q <= apply_restart;
      if (apply_restart) begin
        active_q <= pending_q;
      end else if (apply_live) begin
        active_q <= live_next;
      end

      if (commit_ok) begin
        pending_q       <= shadow_q;
        pending_valid_q <= 1'b1;
      end else if (apply_restart || apply_live) begin
        pending_valid_q <= 1'b0;
      end

      if (restart_commit) begin
        restart_wait_q <= 1'b1;
      end else if (apply_restart) begin
        restart_wait_q <= 1'b0;
      end
    end
  end

  assign front_cfg_o = active_q.front;
  assign demod_cfg_o = active_q.demod;
  assign seq_cfg_o = active_q.seq;
  assign out_cfg_o = active_q.out;
  assign flush_o = flush_q;
  assign close_o = restart_wait_q;

  assign check_fail_o = check_fail;
  assign commit_ok_o = commit_ok;
  assign commit_refused_o = commit_refused;
  assign live_pending_o = pending_valid_q;
  assign restart_pending_o = restart_wait_q;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  `MBT_ASSERT(refused_keeps_sets_a, commit_refused |=> $stable(pending_q) && $stable(
              restart_wait_q), clk_i, rst_ni)
  `MBT_ASSERT(commit_only_when_legal_a, commit_ok |-> check_fail == '0, clk_i, rst_ni)
  `MBT_ASSERT(restart_fields_only_by_flush_a,
              !flush_q |-> $stable(active_q.front.channel) && $stable(active_q.front.cic_ratio) &&
              $stable(active_q.front.cic_shift) && $stable(active_q.front.cic_gain) &&
              $stable(active_q.front.hb_count) && $stable(active_q.demod.filter.mf_coef) &&
              $stable(active_q.demod.filter.be_re) && $stable(active_q.demod.filter.be_im) &&
              $stable(active_q.demod.timing.step) && $stable(active_q.demod.timing.step_recip) &&
              $stable(active_q.demod.carrier.modulation), clk_i, rst_ni)
  `MBT_ASSERT(restart_waits_for_close_a, apply_restart |-> close_o && !packet_open_i, clk_i,
              rst_ni)
  `MBT_ASSERT(live_waits_for_boundary_a,
              $changed(active_q) && !flush_q |-> $past(symbol_boundary_i || idle_i), clk_i,
              rst_ni)
  `MBT_ASSERT_KNOWN(flush_known_a, flush_q, clk_i, rst_ni)
`ifndef SYNTHESIS
  // The output unit closes a packet within its bound, so a restart waits no
  // longer than that, and one clock more when a COMMIT lands on the apply clock
  logic [15:0] close_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_clocks_q <= '0;
    end else if (!restart_wait_q) begin
      close_clocks_q <= '0;
    end else if (close_clocks_q != '1) begin
      close_clocks_q <= close_clocks_q + 16'd1;
    end
  end

  `MBT_ASSERT(close_bounded_a, close_clocks_q <= 16'(TLM_CLOSE_BOUND + 1), clk_i, rst_ni)
`endif

  `MBT_COVER(restart_waited_c, close_o && packet_open_i, clk_i, rst_ni)

endmodule
