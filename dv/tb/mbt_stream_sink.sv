// AXI4-Stream record sink with backpressure and record checks
module mbt_stream_sink #(
    parameter int unsigned DATA_W = 64
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              tvalid_i,
    output logic              tready_o,
    input  logic [DATA_W-1:0] tdata_i,
    input  logic              tlast_i
);

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_SCRIPT
  } ready_mode_e;

  typedef enum int {
    EXPECT_SILENT,
    EXPECT_ANY,
    EXPECT_FILE
  } expect_mode_e;

  typedef struct packed {
    logic              last;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] mask;
  } beat_t;

  // Settings
  ready_mode_e ready_mode = READY_ALWAYS;
  int unsigned ready_per_mille = 500;
  bit ready_script[$];
  expect_mode_e expect_mode = EXPECT_ANY;
  int unsigned record_beats_max = 6;
  // Sequence number field of the header beat; width 0 turns the check off
  int unsigned seq_lsb = 40;
  int unsigned seq_w = 16;
  // Header layout checks of the record format
  bit check_headers = 1'b1;
  int log_fd = 0;

  // Results
  int unsigned errors = 0;
  longint unsigned beats = 0;
  longint unsigned records = 0;
  longint unsigned valid_cycles = 0;
  longint unsigned stall_cycles = 0;
  longint unsigned checked_cycles = 0;

  beat_t expected[$];
  int unsigned script_position = 0;
  int unsigned beat_in_record = 0;
  int unsigned record_beats = 0;
  logic [DATA_W-1:0] last_seq = '0;
  bit seq_seen = 1'b0;
  longint unsigned cycle = 0;

  initial tready_o = 1'b0;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR: stream: %s (cycle %0d)", text, cycle);
  endfunction

  // Each line: last flag, data and compare mask, in hex
  task automatic load_expected(input string path);
    int fd;
    beat_t beat;
    logic [DATA_W-1:0] last;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] mask;

    expected.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%h %h %h", last, data, mask
    ) == 3) begin
      beat.last = last[0];
      beat.data = data;
      beat.mask = mask;
      expected.push_back(beat);
    end
    $fclose(fd);
    expect_mode = EXPECT_FILE;
  endtask

  task automatic open_log(input string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) fail($sformatf("cannot open %s", path));
  endtask

  task automatic set_random_ready(input int unsigned per_mille);
    ready_mode = READY_RANDOM;
    ready_per_mille = per_mille;
  endtask

  // Pattern of ready values, repeated, written as a string of 0 and 1
  task automatic set_script(input string pattern);
    ready_script.delete();
    foreach (pattern[i])
      if (pattern[i] == "0" || pattern[i] == "1") ready_script.push_back(pattern[i] == "1");
    ready_mode = (ready_script.size() != 0) ? READY_SCRIPT : READY_ALWAYS;
    script_position = 0;
  endtask

  function automatic bit done();
    return expect_mode != EXPECT_FILE || expected.size() == 0;
  endfunction

  function automatic void final_check();
    if (expect_mode == EXPECT_FILE && expected.size() != 0)
      fail($sformatf("%0d expected beats never arrived", expected.size()));
    if (beat_in_record != 0) fail("stream ended inside a record");
  endfunction

  // Ready generation
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    case (ready_mode)
      READY_ALWAYS: tready_o <= 1'b1;
      READY_RANDOM: tready_o <= ($urandom_range(999, 0) < ready_per_mille);
      READY_SCRIPT: begin
        tready_o <= ready_script[script_position];
        script_position = (script_position + 1) % ready_script.size();
      end
      default: tready_o <= 1'b1;
    endcase
  end

  // Stream checks
  logic              stalled_q = 1'b0;
  logic [DATA_W-1:0] tdata_q;
  logic              tlast_q;

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      // The first edge is skipped, since the start state is random until it.
      if (cycle > 0 && tvalid_i !== 1'b0) fail("tvalid not low in reset");
      stalled_q <= 1'b0;
      // A reset ends the stream, so a record cut by it is logged and forgotten.
      if (seq_seen || beat_in_record != 0) begin
        if (log_fd != 0) $fdisplay(log_fd, "R %0d %0d", cycle, beat_in_record);
        beat_in_record = 0;
        seq_seen = 1'b0;
      end
    end else begin
      checked_cycles++;
      if ($isunknown(tvalid_i)) fail("tvalid unknown");
      if (tvalid_i === 1'b1) begin
        valid_cycles++;
        if (expect_mode == EXPECT_SILENT) fail("tvalid asserted on a silent stream");
        if ($isunknown(tdata_i) || $isunknown(tlast_i)) fail("tdata or tlast unknown");
      end
      if (stalled_q) begin
        if (tvalid_i !== 1'b1) fail("tvalid dropped while stalled");
        else if (tdata_i !== tdata_q || tlast_i !== tlast_q)
          fail("tdata or tlast changed while stalled");
      end
      if (tvalid_i === 1'b1 && tready_o) accept(tdata_i, tlast_i);
      if (tvalid_i === 1'b1 && !tready_o) stall_cycles++;
      stalled_q <= (tvalid_i === 1'b1) && !tready_o;
      tdata_q   <= tdata_i;
      tlast_q   <= tlast_i;
    end
  end

  function automatic void accept(input logic [DATA_W-1:0] data, input logic last);
    beat_t beat;
    logic [DATA_W-1:0] seq;

    beats++;
    if (log_fd != 0) $fdisplay(log_fd, "B %0d %0d %h", cycle, last, data);

    // header beat carries the sequence number, from 0 after reset
    if (beat_in_record == 0 && seq_w != 0) begin
      seq = (data >> seq_lsb) & ((DATA_W'(1) << seq_w) - 1);
      if (seq_seen && seq != ((last_seq + 1) & ((DATA_W'(1) << seq_w) - 1)))
        fail($sformatf("sequence number %0d after %0d", seq, last_seq));
      if (!seq_seen && seq != 0) fail($sformatf("first sequence number after reset %0d", seq));
      last_seq = seq;
      seq_seen = 1'b1;
    end
    if (beat_in_record == 0 && check_headers) check_header(data);
    if (check_headers && record_beats != 0 && last !== (beat_in_record + 1 == record_beats))
      fail($sformatf("tlast %0d on beat %0d of a %0d-beat record", last, beat_in_record,
                     record_beats));

    if (expect_mode == EXPECT_FILE) begin
      if (expected.size() == 0) fail($sformatf("unexpected beat %h", data));
      else begin
        beat = expected.pop_front();
        if (((data ^ beat.data) & beat.mask) != 0 || last !== beat.last)
          fail($sformatf(
               "record %0d beat %0d: got %0d %h expected %0d %h mask %h",
               records,
               beat_in_record,
               last,
               data,
               beat.last,
               beat.data,
               beat.mask
               ));
      end
    end

    if (last) begin
      records++;
      beat_in_record = 0;
      record_beats = 0;
    end else begin
      beat_in_record++;
      if (beat_in_record >= record_beats_max) fail("record longer than the longest type");
    end
  endfunction

  // Type, length and reserved bits of a header beat
  function automatic void check_header(input logic [DATA_W-1:0] data);
    int unsigned kind;
    int unsigned count;

    kind = int'(data[63:60]);
    count = int'(data[59:56]);
    record_beats = count;
    case (kind)
      1: if (count < 3 || count > 6) fail($sformatf("measurement record of %0d beats", count));
      2: if (count != 3 && count != 4) fail($sformatf("event record of %0d beats", count));
      3: if (count != 5) fail($sformatf("status record of %0d beats", count));
      default: begin
        fail($sformatf("record type %0d in header %h", kind, data));
        record_beats = 0;
      end
    endcase
    if (data[39:35] != 0 || data[31:27] != 0) fail($sformatf("reserved header bits set: %h", data));
    if (kind != 1 && data[25:16] != 0)
      fail($sformatf("measurement-only header bits set in type %0d: %h", kind, data));
  endfunction

endmodule
