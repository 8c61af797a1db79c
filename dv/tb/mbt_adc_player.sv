// ADC model: plays IF sample sets from a file
module mbt_adc_player #(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned WORD_W   = 16
) (
    input  logic                            clk_i,
    output logic                            adc_valid_o,
    output logic [CHANNELS-1:0][WORD_W-1:0] adc_data_o
);

  typedef logic [CHANNELS-1:0][WORD_W-1:0] sample_set_t;

  sample_set_t samples[$];

  // Settings
  bit running = 1'b0;
  bit wrap = 1'b1;
  int unsigned gap_per_mille = 0;
  int unsigned gap_max = 1;
  bit garbage_in_gaps = 1'b1;

  // Progress
  longint unsigned played = 0;
  longint unsigned gap_cycles = 0;
  int unsigned position = 0;
  bit finished = 1'b0;
  int unsigned errors = 0;

  int unsigned gap_left = 0;

  // Pass scrambling. Every pass through the file starts at an offset and
  // with a sign drawn from a splitmix64 sequence, the same for all channels
  // so that a copied channel stays a copy. The model runs the same sequence.
  bit scrambled = 1'b0;
  longint unsigned mix_state = 0;
  bit pass_open = 1'b0;
  int unsigned pass_offset = 0;
  bit pass_negate = 1'b0;
  longint unsigned passes = 0;
  int pass_fd = 0;

  // Added carrier, generated sample by sample on top of the file
  localparam real SAMPLE_RATE = 600.0e6;
  localparam real FULL_SCALE = 8192.0;
  localparam real TWO_PI = 6.283185307179586;
  bit carrier_on = 1'b0;
  real carrier_freq = 0.0;
  real carrier_rate = 0.0;
  real carrier_cycles = 0.0;
  real carrier_amplitude[CHANNELS];
  real carrier_phase[CHANNELS];
  longint unsigned segment_samples = 0;
  real segment_freq = 0.0;

  initial begin
    adc_valid_o = 1'b0;
    adc_data_o  = '0;
    foreach (carrier_amplitude[c]) begin
      carrier_amplitude[c] = 0.0;
      carrier_phase[c] = 0.0;
    end
  end

  // Each line holds one set as CHANNELS hex words, channel 0 first.
  task automatic load(input string path);
    int fd;
    int count;
    sample_set_t set;
    logic [WORD_W-1:0] word;

    samples.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      errors++;
      $display("ERROR: adc: cannot open %s", path);
      return;
    end
    forever begin
      for (int c = 0; c < CHANNELS; c++) begin
        count = $fscanf(fd, "%h", word);
        if (count != 1) break;
        set[c] = word;
      end
      if (count != 1) break;
      samples.push_back(set);
    end
    $fclose(fd);
    position = 0;
    pass_open = 1'b0;
    finished = 1'b0;
    if (samples.size() == 0) begin
      errors++;
      $display("ERROR: adc: no samples in %s", path);
    end else begin
      $display("adc: %0d sample sets from %s", samples.size(), path);
    end
  endtask

  // Carrier in Hz and Hz/s from the next sample on. The phase runs on
  // without a step, and the frequency ramps from freq_hz at the rate given.
  task automatic carrier(input real freq_hz, input real rate_hz_s);
    segment_freq = freq_hz;
    carrier_rate = rate_hz_s;
    segment_samples = 0;
    carrier_freq = freq_hz;
    carrier_on = 1'b1;
  endtask

  // Amplitude of channel c in full scale and its phase in radians against channel 0
  task automatic carrier_level(input int unsigned c, input real amplitude, input real phase = 0.0);
    carrier_amplitude[c] = amplitude;
    carrier_phase[c] = phase;
  endtask

  function automatic real current_freq();
    return carrier_freq;
  endfunction

  function automatic logic [WORD_W-1:0] add_carrier(input logic [WORD_W-1:0] word, input int c);
    real value;
    longint code;
    code = longint'($signed(word)) >>> 2;
    value = carrier_amplitude[c] * FULL_SCALE * $cos(TWO_PI * carrier_cycles + carrier_phase[c]);
    code = code + longint'($rtoi(value + ((value < 0.0) ? -0.5 : 0.5)));
    if (code > 8191) code = 8191;
    if (code < -8192) code = -8192;
    return WORD_W'(code << 2);
  endfunction

  task automatic start(input bit wrap_around = 1'b1);
    wrap = wrap_around;
    finished = 1'b0;
    running = 1'b1;
  endtask

  task automatic stop();
    running = 1'b0;
  endtask

  task automatic rewind();
    position = 0;
    pass_open = 1'b0;
    finished = 1'b0;
  endtask

  task automatic scramble(input longint unsigned seed);
    scrambled = 1'b1;
    mix_state = seed;
    if (pass_fd != 0) $fdisplay(pass_fd, "seed %0d", seed);
  endtask

  // Files that are not noise (a DC step) play as written
  task automatic plain();
    scrambled = 1'b0;
    if (pass_fd != 0) $fdisplay(pass_fd, "plain");
  endtask

  task automatic open_log(input string path);
    pass_fd = $fopen(path, "w");
    if (pass_fd == 0) begin
      errors++;
      $display("ERROR: adc: cannot write %s", path);
    end
  endtask

  function automatic longint unsigned next_mix();
    longint unsigned z;
    mix_state = mix_state + 64'h9E37_79B9_7F4A_7C15;
    z = mix_state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic void open_pass();
    longint unsigned draw;
    if (scrambled) begin
      draw = next_mix();
      pass_offset = int'(draw % longint'(samples.size()));
      pass_negate = draw[63];
    end else begin
      pass_offset = 0;
      pass_negate = 1'b0;
    end
    if (pass_fd != 0) begin
      $fdisplay(pass_fd, "pass %0d %0d %0d %0d", played, samples.size(), pass_offset, pass_negate);
      $fflush(pass_fd);
    end
    passes++;
    pass_open = 1'b1;
  endfunction

  // Negation saturates, so -8192 plays as 8191
  function automatic sample_set_t pass_sample();
    sample_set_t set;
    longint code;
    int unsigned index;
    index = position + pass_offset;
    if (index >= samples.size()) index -= samples.size();
    set = samples[index];
    if (!scrambled) return set;
    for (int c = 0; c < CHANNELS; c++) begin
      code = longint'($signed(set[c])) >>> 2;
      if (pass_negate) code = -code;
      if (code > 8191) code = 8191;
      set[c] = WORD_W'(code << 2);
    end
    return set;
  endfunction

  // Random valid gaps, gap lengths 1 to length_max clocks
  task automatic set_gaps(input int unsigned per_mille, input int unsigned length_max = 1);
    gap_per_mille = per_mille;
    gap_max = (length_max == 0) ? 1 : length_max;
  endtask

  // Forced gap of a number of clocks from the next edge on
  task automatic pause(input int unsigned cycles);
    gap_left = cycles;
  endtask

  task automatic wait_played(input longint unsigned count);
    while (played < count) @(posedge clk_i);
  endtask

  function automatic sample_set_t random_set();
    sample_set_t set;
    for (int c = 0; c < CHANNELS; c++) set[c] = WORD_W'($urandom());
    return set;
  endfunction

  // Data outside valid clocks is random so that a design that looks at it shows up.
  always @(posedge clk_i) begin
    if (running && !finished && samples.size() != 0 && gap_left == 0 &&
        !(gap_per_mille != 0 && $urandom_range(
            999, 0
        ) < gap_per_mille)) begin
      adc_valid_o <= 1'b1;
      if (!pass_open) open_pass();
      if (carrier_on) begin
        // A declaration with an initializer here is static and is set only
        // once, so the set is loaded from the file by a separate assignment.
        sample_set_t set;
        set = pass_sample();
        for (int c = 0; c < CHANNELS; c++) set[c] = add_carrier(set[c], c);
        adc_data_o <= set;
        // frequency from the segment start, so a long ramp gathers no rounding
        segment_samples++;
        carrier_freq = segment_freq + carrier_rate * real'(segment_samples) / SAMPLE_RATE;
        carrier_cycles = carrier_cycles + carrier_freq / SAMPLE_RATE;
        carrier_cycles = carrier_cycles - $floor(carrier_cycles);
      end else begin
        adc_data_o <= pass_sample();
      end
      played      <= played + 1;
      if (position + 1 == samples.size()) begin
        position = 0;
        pass_open = 1'b0;
        if (!wrap) finished = 1'b1;
      end else begin
        position = position + 1;
      end
    end else begin
      adc_valid_o <= 1'b0;
      if (garbage_in_gaps) adc_data_o <= random_set();
      if (running) gap_cycles <= gap_cycles + 1;
      if (gap_left != 0) gap_left = gap_left - 1;
      else if (running && !finished && gap_per_mille != 0 && gap_max > 1)
        gap_left = $urandom_range(gap_max - 1, 0);
    end
  end

endmodule
