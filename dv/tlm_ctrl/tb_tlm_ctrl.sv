// Control unit testbench: register file, sequencer and NCO steering with a
// stand-in demodulator and NCO
module tb_tlm_ctrl;
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
  import mbt_tlm_reg_pkg::*;

  localparam time PERIOD = 1667ps;
  localparam int unsigned STATUS_LAG = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // APB
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  mbt_apb_master u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  // Stand-in demodulator status, driven from a register so that the tests'
  // changes reach the design after a clock edge
  tlm_demod_status_t demod_status;
  tlm_demod_status_t status_drive;

  always @(posedge clk) demod_status <= status_drive;

  logic              symbol_valid;
  nco_cmd_t          loop_cmd;
  timestamp_t        time_drive;

  tlm_front_cfg_t    front_cfg;
  tlm_demod_cfg_t    demod_cfg;
  tlm_seq_cfg_t      seq_cfg;
  tlm_out_cfg_t      out_cfg;
  logic              enable;
  logic              flush;
  logic              close;
  nco_cmd_t          host_cmd;
  nco_cmd_t          nco_cmd;
  nco_status_t       nco_status;
  logic              steer_clamp;

  tlm_state_e        state;
  tlm_owner_e        owner;
  tlm_loop_ctrl_t    loop_ctrl;
  tlm_event_t        seq_event;
  tlm_cause_e        cause;
  logic              settled;
  logic       [8:0]  sweep_index;
  logic              sweep_start;
  logic              frame_recentre;
  logic              lock_lost;

  mbt_tlm_regs u_regs (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .state_i          (state),
      .owner_i          (owner),
      .cause_i          (cause),
      .settled_i        (settled),
      .sweep_index_i    (sweep_index),
      .lock_lost_i      (lock_lost),
      .nco_status_i     (nco_status),
      .front_sat_i      ('0),
      .chain_sample_i   ('0),
      .demod_status_i   (demod_status),
      .symbol_boundary_i(symbol_valid),
      .steer_clamp_i    (steer_clamp),
      .pps_i            (1'b0),
      .time_i           (time_drive),
      .symbol_level_i   ('0),
      .record_level_i   ('0),
      .soft_sat_i       (1'b0),
      .pps_reject_i     (1'b0),
      .pps_missing_i    (1'b0),
      .symbol_drop_i    (1'b0),
      .record_drop_i    (1'b0),
      .packet_open_i    (1'b0),
      .close_o          (close),
      .front_cfg_o      (front_cfg),
      .demod_cfg_o      (demod_cfg),
      .seq_cfg_o        (seq_cfg),
      .out_cfg_o        (out_cfg),
      .enable_o         (enable),
      .flush_o          (flush),
      .host_cmd_o       (host_cmd),
      .pps_period_o     (),
      .pps_window_o     (),
      .pps_rearm_o      (),
      .seconds_load_o   (),
      .seconds_o        (),
      .status_req_o     ()
  );

  mbt_tlm_sequencer u_sequencer (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .restart_i       (flush),
      .cfg_i           (seq_cfg),
      .symbol_clocks_i (demod_cfg.carrier.symbol_clocks),
      .be_clocks_i     (demod_cfg.carrier.be_clocks),
      .fll_converged_i (demod_status.fll_converged),
      .carrier_locked_i(demod_status.carrier_locked),
      .lock_confirmed_i(demod_status.lock_confirmed),
      .handover_done_i (demod_status.handover_done),
      .be_alarm_i      (demod_status.be_alarm),
      .state_o         (state),
      .owner_o         (owner),
      .ctrl_o          (loop_ctrl),
      .event_o         (seq_event),
      .cause_o         (cause),
      .settled_o       (settled),
      .sweep_index_o   (sweep_index),
      .sweep_start_o   (sweep_start),
      .frame_recentre_o(frame_recentre),
      .lock_lost_o     (lock_lost)
  );

  mbt_tlm_nco_steer u_steer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .owner_i      (owner),
      .host_cmd_i   (host_cmd),
      .loop_cmd_i   (loop_cmd),
      .limit_lo_i   (front_cfg.limit_lo),
      .limit_hi_i   (front_cfg.limit_hi),
      .advance_i    (1'b1),
      .recentre_i   (frame_recentre),
      .sweep_start_i(sweep_start),
      .sweep_index_i(sweep_index),
      .sweep_step_i (seq_cfg.sweep_step),
      .nco_freq_i   (nco_status.freq),
      .nco_rate_i   (nco_status.rate),
      .nco_cmd_o    (nco_cmd),
      .clamp_o      (steer_clamp)
  );

  // -------------------------------------------------------------------------
  // Stand-in NCO: writes apply in the clock after the steering, the rate is
  // added every clock and the status is STATUS_LAG clocks old
  // -------------------------------------------------------------------------
  logic signed [63:0] nco_freq;
  logic signed [31:0] nco_rate;
  logic signed [63:0] freq_pipe[STATUS_LAG];
  logic signed [31:0] rate_pipe[STATUS_LAG];
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      nco_freq <= '0;
      nco_rate <= '0;
      for (int i = 0; i < STATUS_LAG; i++) begin
        freq_pipe[i] <= '0;
        rate_pipe[i] <= '0;
      end
    end else begin
      logic signed [63:0] f;
      logic signed [31:0] r;
      f = nco_freq;
      r = nco_rate;
      if (nco_cmd.valid) begin
        if (nco_cmd.mode == NCO_LOAD) begin
          if (nco_cmd.freq_en) f = nco_cmd.freq;
          if (nco_cmd.rate_en) r = nco_cmd.rate;
        end else begin
          if (nco_cmd.freq_en) f = f + nco_cmd.freq;
          if (nco_cmd.rate_en) r = r + nco_cmd.rate;
        end
      end
      nco_freq <= f + 64'(r);
      nco_rate <= r;
      freq_pipe[0] <= nco_freq;
      rate_pipe[0] <= nco_rate;
      for (int i = 1; i < STATUS_LAG; i++) begin
        freq_pipe[i] <= freq_pipe[i-1];
        rate_pipe[i] <= rate_pipe[i-1];
      end
    end
  end

  always_comb begin
    nco_status           = '0;
    nco_status.freq      = freq_pipe[STATUS_LAG-1];
    nco_status.rate      = rate_pipe[STATUS_LAG-1];
  end

  // Loop writes: random add-mode moves while the loops own the NCO, as an
  // FLL that wanders would make
  bit loop_writes = 1'b0;

  always @(posedge clk) begin
    loop_cmd <= '0;
    if (loop_writes && !loop_ctrl.hold && $urandom_range(99) == 0) begin
      loop_cmd.valid   <= 1'b1;
      loop_cmd.mode    <= NCO_ADD;
      loop_cmd.freq_en <= 1'b1;
      loop_cmd.rate_en <= 1'b1;
      loop_cmd.freq    <= 64'($signed(32'($urandom()))) <<< 16;
      loop_cmd.rate    <= 32'($signed(16'($urandom())));
    end
  end

  // -------------------------------------------------------------------------
  // Checks that run in every test
  // -------------------------------------------------------------------------
  int unsigned errors = 0;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR: %s (cycle %0d)", text, cycle);
  endfunction

  // Owner table of the control page
  always @(posedge clk) begin
    if (rst_n) begin
      tlm_owner_e expected;
      unique case (state)
        TLM_IDLE: expected = TLM_OWNER_HOST;
        TLM_SWEEP: expected = TLM_OWNER_SWEEP;
        TLM_HOLD: expected = TLM_OWNER_NONE;
        default: expected = TLM_OWNER_LOOP;
      endcase
      if (owner !== expected) fail($sformatf("owner %0d in state %0d", owner, state));
      if (loop_ctrl.hold !== (state == TLM_HOLD)) fail("hold outside HOLD");
      if (loop_ctrl.costas !== (state == TLM_LOCK || state == TLM_TRACK)) fail("costas control");
      if (loop_ctrl.fll !== (state == TLM_PULL_IN || state == TLM_LOCK)) fail("fll control");
    end
  end

  // Event log
  typedef struct {
    longint unsigned cycle;
    tlm_state_e      from;
    tlm_state_e      to;
    tlm_cause_e      cause;
  } event_entry_t;

  event_entry_t events[$];
  bit verbose = 1'b0;

  always @(posedge clk) begin
    if (rst_n && seq_event.valid) begin
      if (verbose)
        $display("event %0d: %0d to %0d cause %0d", cycle, seq_event.from, seq_event.to,
                 seq_event.cause);
      events.push_back('{cycle, seq_event.from, seq_event.to, seq_event.cause});
    end
  end

  task automatic wait_event(input tlm_state_e to, input tlm_cause_e cause_expected,
                            input longint unsigned after, input longint unsigned clocks,
                            input string what);
    event_entry_t entry;
    longint unsigned limit;
    limit = cycle + 2_000_000;
    while (events.size() == 0 && cycle < limit) @(posedge clk);
    if (events.size() == 0) begin
      fail($sformatf("%s: no event", what));
      return;
    end
    entry = events.pop_front();
    if (entry.to != to || entry.cause != cause_expected)
      fail($sformatf("%s: event to %0d cause %0d, expected to %0d cause %0d", what, entry.to,
                     entry.cause, to, cause_expected));
    if (clocks != 0 && entry.cycle - after != clocks)
      fail($sformatf("%s: %0d clocks, expected %0d", what, entry.cycle - after, clocks));
  endtask

  function automatic longint unsigned last_event_cycle();
    return events.size() == 0 ? cycle : events[0].cycle;
  endfunction

  // -------------------------------------------------------------------------
  // Commit checks against the table written by stim.py
  // -------------------------------------------------------------------------
  task automatic run_commit_checks(input string out_dir);
    int fd;
    string kind;
    int unsigned address;
    int unsigned data;
    int unsigned cases;
    int unsigned accepted;
    logic [31:0] fail_bits;
    logic [31:0] read_data;
    logic slverr;

    fd = $fopen({out_dir, "/cases.txt"}, "r");
    if (fd == 0) begin
      fail("no cases.txt");
      return;
    end
    cases = 0;
    accepted = 0;
    while ($fscanf(fd, "%s %h", kind, address) == 2) begin
      if (kind == "w") begin
        void'($fscanf(fd, "%h", data));
        u_apb.write(12'(address), data);
      end else begin
        fail_bits = address;
        u_apb.read(TLM_ADDR_SHADOW_CHECK, read_data);
        if (read_data !== fail_bits)
          fail($sformatf("case %0d: SHADOW_CHECK %05h, expected %05h", cases, read_data, fail_bits));
        u_apb.transfer(1'b1, TLM_ADDR_COMMIT, 32'd1, 4'hF, read_data, slverr);
        if (slverr !== (fail_bits != 0))
          fail($sformatf("case %0d: COMMIT pslverr %0b with checks %05h", cases, slverr, fail_bits));
        accepted += (slverr === 1'b0);
        cases++;
      end
    end
    $fclose(fd);
    $display("tb_tlm_ctrl: %0d commit cases, %0d accepted", cases, accepted);
    if (cases < 100) fail("too few commit cases");
  endtask

  // -------------------------------------------------------------------------
  // Register map: reset values, read-back through the field masks, errors
  // -------------------------------------------------------------------------
  task automatic run_registers(input string out_dir);
    int fd;
    string kind;
    int unsigned address;
    int unsigned data;
    int unsigned accesses;

    fd = $fopen({out_dir, "/cases.txt"}, "r");
    if (fd == 0) begin
      fail("no cases.txt");
      return;
    end
    accesses = 0;
    while ($fscanf(fd, "%s %h", kind, address) == 2) begin
      unique case (kind)
        "w": begin
          void'($fscanf(fd, "%h", data));
          u_apb.write(12'(address), data);
        end
        "r": begin
          void'($fscanf(fd, "%h", data));
          u_apb.read_check(12'(address), data, '1, "register");
        end
        "m": begin
          logic [31:0] mask;
          void'($fscanf(fd, "%h %h", data, mask));
          u_apb.read_check(12'(address), data, mask, "register");
        end
        "i": repeat (address) @(posedge clk);
        "d": begin
          logic [31:0] rate;
          logic [15:0] error, metric, esn0;
          logic valid;
          logic [4:0] levels;
          void'($fscanf(fd, "%h %h %h %h %h %h", rate, error, metric, esn0, valid, levels));
          status_drive.agc_gain       = 16'(address);
          status_drive.rate_offset    = rate;
          status_drive.be_error       = error;
          status_drive.lock_metric    = metric;
          status_drive.esn0_db        = esn0;
          status_drive.esn0_valid     = valid;
          status_drive.fll_converged  = levels[0];
          status_drive.handover_done  = levels[1];
          status_drive.carrier_locked = levels[2];
          status_drive.be_alarm       = levels[3];
          status_drive.timing_flag    = levels[4];
          // The block-end pulse is dropped at the falling edge, so that the
          // status register has taken it at exactly one rising edge.
          @(posedge clk);
          @(negedge clk);
          status_drive.esn0_valid = 1'b0;
          repeat (4) @(posedge clk);
        end
        "e": u_apb.expect_slverr(1'b0, 12'(address));
        "x": u_apb.expect_slverr(1'b1, 12'(address), 32'hFFFF_FFFF);
        default: fail({"unknown access ", kind});
      endcase
      accesses++;
    end
    $fclose(fd);
    $display("tb_tlm_ctrl: %0d register accesses", accesses);
    if (accesses < 400) fail("too few register accesses");
  endtask

  // -------------------------------------------------------------------------
  // Host loads: read-only writes, the time capture and clamped host loads,
  // from the list written by stim.py
  // -------------------------------------------------------------------------
  nco_cmd_t steer_writes[$];

  always @(posedge clk) begin
    if (rst_n && nco_cmd.valid) steer_writes.push_back(nco_cmd);
  end

  task automatic run_loads(input string out_dir);
    int fd;
    string kind;
    logic [31:0] address;
    logic [63:0] first;
    logic [31:0] second;
    int unsigned free_running;
    logic [31:0] data;
    int unsigned loads;

    fd = $fopen({out_dir, "/cases.txt"}, "r");
    if (fd == 0) begin
      fail("no cases.txt");
      return;
    end
    loads = 0;
    while ($fscanf(fd, "%s", kind) == 1) begin
      unique case (kind)
        "w": begin
          void'($fscanf(fd, "%h %h", address, second));
          u_apb.write(12'(address), second);
        end
        "x": begin
          void'($fscanf(fd, "%h %h", address, second));
          u_apb.expect_slverr(1'b1, 12'(address), second);
        end
        "r": begin
          void'($fscanf(fd, "%h %h", address, second));
          u_apb.read_check(12'(address), second, '1, "register");
        end
        "t": begin
          void'($fscanf(fd, "%h %h %d", first, second, free_running));
          time_drive.seconds      = first[31:0];
          time_drive.ticks        = second[29:0];
          time_drive.free_running = free_running[0];
        end
        "c": begin
          void'($fscanf(fd, "%h %h", first, second));
          steer_writes.delete();
          u_apb.write(TLM_ADDR_COMMIT, 32'd1);
          repeat (32) @(posedge clk);
          if (steer_writes.size() != 1) begin
            fail($sformatf("load %0d: %0d NCO writes after COMMIT", loads, steer_writes.size()));
          end else if (steer_writes[0].mode != NCO_LOAD || !steer_writes[0].freq_en ||
                       !steer_writes[0].rate_en || steer_writes[0].freq != first ||
                       steer_writes[0].rate != second) begin
            fail($sformatf("load %0d: mode %0d freq %h rate %h, expected freq %h rate %h", loads,
                           steer_writes[0].mode, steer_writes[0].freq, steer_writes[0].rate, first,
                           second));
          end
          loads++;
        end
        "k": begin
          u_apb.write(TLM_ADDR_COMMIT, 32'd1);
          repeat (32) @(posedge clk);
          u_apb.write(TLM_ADDR_FLAGS, 32'hFFFF_FFFF);
        end
        "f": begin
          void'($fscanf(fd, "%d", free_running));
          u_apb.read(TLM_ADDR_FLAGS, data);
          if (data[9] != free_running[0])
            fail($sformatf("load %0d: CLAMP_HIT %0b, expected %0b", loads - 1, data[9],
                           free_running[0]));
          u_apb.write(TLM_ADDR_FLAGS, 32'hFFFF_FFFF);
        end
        default: fail({"cases.txt: unknown line ", kind});
      endcase
    end
    $fclose(fd);
    $display("tb_tlm_ctrl: %0d host loads checked", loads);
    if (loads < 30) fail("too few host loads");
  endtask

  // -------------------------------------------------------------------------
  // Sequencer transitions and bounds
  // -------------------------------------------------------------------------
  localparam int unsigned SYMBOL = 600;
  localparam int unsigned BE = 50;
  localparam int unsigned FLL_WAIT = 3;
  localparam int unsigned LOCK_WAIT = 2;
  localparam int unsigned HOLD_WAIT = 2;

  task automatic configure(input int unsigned steps, input int unsigned step);
    u_apb.write(TLM_ADDR_CAR_SYMBOL_CLOCKS, SYMBOL);
    u_apb.write(TLM_ADDR_CAR_BE_CLOCKS, BE);
    u_apb.write(TLM_ADDR_SEQ_PULL_IN, FLL_WAIT | (1 << 16));
    u_apb.write(TLM_ADDR_SEQ_TIMEOUT, LOCK_WAIT | (HOLD_WAIT << 16));
    u_apb.write(TLM_ADDR_SEQ_SWEEP, steps);
    u_apb.write(TLM_ADDR_SEQ_SWEEP_STEP, step);
    u_apb.write(TLM_ADDR_SEQ_NOMINAL_LO, 32'h1234_0000);
    u_apb.write(TLM_ADDR_SEQ_NOMINAL_HI, 32'h0000_0123);
    u_apb.write(TLM_ADDR_SEQ_NOMINAL_RATE, 32'd70_000);
    u_apb.write(TLM_ADDR_COMMIT, 32'd1);
  endtask

  task automatic run_sequencer();
    longint unsigned entry;
    logic [31:0] data;

    configure(2, 32'h0001_0000);
    status_drive = '0;
    u_apb.write(TLM_ADDR_CONTROL, 32'd1);
    entry = cycle;
    wait_event(TLM_PULL_IN, TLM_CAUSE_ENABLE, 0, 0, "enable");

    // No convergence: PULL_IN lasts FLL_WAIT updates and one clock, SWEEP 32
    for (int step = 0; step < 6; step++) begin
      entry = last_event_cycle();
      wait_event(TLM_SWEEP, TLM_CAUSE_FLL_TIMEOUT, entry, 0, "fll timeout");
      entry = cycle;
      wait_event(TLM_PULL_IN, TLM_CAUSE_STEP_DONE, 0, 0, "step done");
    end
    if (events.size() != 0) fail("extra events");

    // Visit lengths from the event clocks
    begin
      event_entry_t pull_in;
      event_entry_t sweep;
      events.delete();
      @(posedge clk iff (seq_event.valid && seq_event.to == TLM_PULL_IN));
      pull_in.cycle = cycle;
      @(posedge clk iff (seq_event.valid && seq_event.to == TLM_SWEEP));
      sweep.cycle = cycle;
      if (sweep.cycle - pull_in.cycle != FLL_WAIT * BE + 1)
        fail($sformatf("PULL_IN visit %0d clocks, expected %0d", sweep.cycle - pull_in.cycle,
                       FLL_WAIT * BE + 1));
      @(posedge clk iff (seq_event.valid && seq_event.to == TLM_PULL_IN));
      if (cycle - sweep.cycle != TLM_SWEEP_CLOCKS)
        fail($sformatf("SWEEP visit %0d clocks, expected %0d", cycle - sweep.cycle,
                       TLM_SWEEP_CLOCKS));
      pull_in.cycle = cycle;
      events.delete();

      // Convergence after the first update of the visit
      status_drive.fll_converged = 1'b1;
      @(posedge clk iff (seq_event.valid));
      if (seq_event.to != TLM_LOCK || seq_event.cause != TLM_CAUSE_CONVERGED)
        fail("converged did not reach LOCK");
      if (cycle - pull_in.cycle != BE + 1)
        fail($sformatf("converged after %0d clocks, expected %0d", cycle - pull_in.cycle, BE + 1));
      if (!loop_ctrl.handover) fail("no handover pulse on LOCK entry");
      entry = cycle;
      events.delete();
    end

    // LOCK times out after LOCK_WAIT symbols
    status_drive.fll_converged = 1'b0;
    @(posedge clk iff (seq_event.valid));
    if (seq_event.to != TLM_PULL_IN || seq_event.cause != TLM_CAUSE_LOCK_TIMEOUT ||
        cycle - entry != LOCK_WAIT * SYMBOL + 1)
      fail($sformatf("LOCK timeout: to %0d cause %0d after %0d clocks", seq_event.to,
                     seq_event.cause, cycle - entry));

    // Converge into LOCK with a lock carried through the handover but not
    // confirmed since: LOCK waits for the confirmation
    status_drive.fll_converged = 1'b1;
    @(posedge clk iff (seq_event.valid && seq_event.to == TLM_LOCK));
    entry = cycle;
    status_drive.fll_converged = 1'b0;
    status_drive.carrier_locked = 1'b1;
    status_drive.lock_confirmed = 1'b0;
    status_drive.handover_done = 1'b1;
    repeat (SYMBOL) begin
      @(posedge clk);
      if (seq_event.valid)
        fail($sformatf("LOCK left to %0d (cause %0d) with the lock not confirmed", seq_event.to,
                       seq_event.cause));
    end
    if (state != TLM_LOCK) fail("not in LOCK while the lock is not confirmed");

    // Confirmation: TRACK once the level has passed the status register
    status_drive.lock_confirmed = 1'b1;
    entry = cycle;
    @(posedge clk iff (seq_event.valid));
    if (seq_event.to != TLM_TRACK || seq_event.cause != TLM_CAUSE_LOCKED) fail("no TRACK");
    if (cycle - entry > 3)
      fail($sformatf("TRACK %0d clocks after the confirmation, expected 3 at most", cycle - entry));

    // TRACK reads carrier_locked alone
    status_drive.lock_confirmed = 1'b0;
    repeat (100) begin
      @(posedge clk);
      if (seq_event.valid) fail("TRACK left on lock_confirmed low with carrier_locked high");
    end
    status_drive.lock_confirmed = 1'b1;

    // Lock lost, HOLD, regained through LOCK, where a detector that locks
    // again is confirmed in the same update
    status_drive.carrier_locked = 1'b0;
    status_drive.lock_confirmed = 1'b0;
    @(posedge clk iff (seq_event.valid));
    if (seq_event.to != TLM_HOLD || seq_event.cause != TLM_CAUSE_LOCK_LOST) fail("no HOLD");
    repeat (100) @(posedge clk);
    status_drive.carrier_locked = 1'b1;
    status_drive.lock_confirmed = 1'b1;
    @(posedge clk iff (seq_event.valid));
    if (seq_event.to != TLM_LOCK) fail("HOLD did not return to LOCK");
    entry = cycle;
    @(posedge clk iff (seq_event.valid));
    if (seq_event.to != TLM_TRACK || seq_event.cause != TLM_CAUSE_LOCKED)
      fail("LOCK did not return to TRACK");
    if (cycle - entry > 2)
      fail($sformatf("TRACK %0d clocks after LOCK with the lock confirmed, expected 2 at most",
                     cycle - entry));
    u_apb.read_check(TLM_ADDR_FLAGS, 1 << TLM_FLAG_LOCK_LOST, 1 << TLM_FLAG_LOCK_LOST, "lock lost");

    // HOLD timeout, with the sweep back at the centre
    status_drive.carrier_locked = 1'b0;
    status_drive.lock_confirmed = 1'b0;
    @(posedge clk iff (seq_event.valid && seq_event.to == TLM_HOLD));
    entry = cycle;
    @(posedge clk iff (seq_event.valid));
    if (seq_event.to != TLM_PULL_IN || seq_event.cause != TLM_CAUSE_HOLD_TIMEOUT ||
        cycle - entry != HOLD_WAIT * SYMBOL + 1)
      fail($sformatf("HOLD timeout: to %0d cause %0d after %0d clocks", seq_event.to,
                     seq_event.cause, cycle - entry));
    if (sweep_index != 0) fail("sweep index not back at the centre");

    // A band-edge alarm in TRACK is a false lock
    status_drive.fll_converged = 1'b1;
    status_drive.carrier_locked = 1'b1;
    status_drive.lock_confirmed = 1'b1;
    @(posedge clk iff (seq_event.valid && seq_event.to == TLM_TRACK));
    status_drive.be_alarm = 1'b1;
    @(posedge clk iff (seq_event.valid));
    if (seq_event.to != TLM_PULL_IN || seq_event.cause != TLM_CAUSE_BAND_EDGE)
      fail("band-edge alarm did not leave TRACK");
    status_drive.be_alarm = 1'b0;

    // A restart commit while running goes to PULL_IN and clears the loops
    @(posedge clk iff (seq_event.valid && seq_event.to == TLM_TRACK));
    u_apb.write(TLM_ADDR_COMMIT, 32'd3);
    @(posedge clk iff (seq_event.valid));
    if (seq_event.to != TLM_PULL_IN || seq_event.cause != TLM_CAUSE_RESTART)
      fail("restart did not go to PULL_IN");
    if (!loop_ctrl.clear) fail("no clear on restart");

    // ENABLE cleared: IDLE in the second clock after the access clock
    u_apb.write(TLM_ADDR_CONTROL, 32'd0);
    entry = cycle;
    @(posedge clk iff (seq_event.valid));
    if (seq_event.to != TLM_IDLE || seq_event.cause != TLM_CAUSE_DISABLE)
      fail("ENABLE cleared did not reach IDLE");
    u_apb.read(TLM_ADDR_STATUS, data);
    if (data[2:0] != 3'(TLM_IDLE) || data[5:4] != 2'(TLM_OWNER_HOST) ||
        data[19:16] != 4'(TLM_CAUSE_DISABLE))
      fail($sformatf("STATUS %08h in IDLE", data));
  endtask

  // -------------------------------------------------------------------------
  // Sweep: the NCO sits at the frame plus k steps after each SWEEP visit
  // -------------------------------------------------------------------------
  task automatic run_sweep();
    localparam longint STEP = 64'h0001_0000;
    longint signed frame_start;
    longint signed frame_rate;
    longint unsigned load_cycle;
    int k_expected[$] = '{1, -1, 2, -2, 0, 1, -1};
    int k;
    longint signed expected;
    longint signed error;

    configure(2, 32'(STEP));
    loop_writes = 1'b1;
    status_drive = '0;
    u_apb.write(TLM_ADDR_CONTROL, 32'd1);
    frame_start = 64'h0000_0123_1234_0000;
    frame_rate = 70_000;
    @(posedge clk iff (nco_cmd.valid));
    load_cycle = cycle + 1;
    events.delete();

    foreach (k_expected[i]) begin
      @(posedge clk iff (seq_event.valid && seq_event.to == TLM_PULL_IN &&
                         seq_event.cause == TLM_CAUSE_STEP_DONE));
      k = k_expected[i];
      expected = frame_start + frame_rate * longint'(cycle - load_cycle) + k * (STEP <<< 32);
      error = nco_freq - expected;
      if (error < 0) error = -error;
      // Status age and the frame's pauses, a few clocks of the rate each
      if (error > frame_rate * 64)
        fail($sformatf("step %0d (k = %0d): NCO %h, expected %h", i, k, nco_freq, expected));
      if (nco_rate != frame_rate)
        fail($sformatf("step %0d: NCO rate %0d, expected %0d", i, nco_rate, frame_rate));
    end
    loop_writes = 1'b0;
  endtask

  // -------------------------------------------------------------------------
  // Main
  // -------------------------------------------------------------------------
  initial begin
    string out_dir;
    string test_name;
    longint unsigned watchdog;

    status_drive = '0;
    symbol_valid = 1'b0;
    time_drive = '0;
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "missing +out");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "missing +test");
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 1_000_000;
    u_apb.expected_waits = 1;
    verbose = $test$plusargs("verbose");

    fork
      begin
        repeat (watchdog) @(posedge clk);
        $fatal(1, "watchdog");
      end
    join_none

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (3) @(posedge clk);

    unique case (test_name)
      "commit_checks": run_commit_checks(out_dir);
      "sequencer": run_sequencer();
      "sweep": run_sweep();
      "registers": run_registers(out_dir);
      "loads", "loads_same_commit": run_loads(out_dir);
      default: fail({"unknown test ", test_name});
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0 && u_apb.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors + u_apb.errors);
    $finish;
  end

endmodule
