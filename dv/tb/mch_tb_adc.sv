// Four ADC streams with the sample-time counter, behind a model of the RF front end's gain stage
module mch_tb_adc #(
    parameter int CHAINS = 4,
    parameter int ADC_W = 12,
    parameter int GAIN_W = 8
) (
    input  logic                      clk,
    output logic [CHAINS*2*ADC_W-1:0] tdata,
    output logic [CHAINS-1:0]         tvalid,
    output logic [63:0]               sample_time,
    input  logic [CHAINS*GAIN_W-1:0]  agc_gain,
    input  logic [CHAINS-1:0]         agc_hold,
    input  logic                      rst_n
);

  import mch_tb_pkg::*;

  localparam int SW = 2 * ADC_W;
  localparam int MAXV = (1 << (ADC_W - 1)) - 1;
  localparam int HISTORY = 4096;

  // playback: one entry a sample slot, taken in order; idle slots follow when the list runs out
  typedef struct {
    longint unsigned stamp;
    logic [CHAINS-1:0] valid;
    logic [CHAINS*SW-1:0] word;
  } slot_t;

  slot_t slots_left[$];
  longint unsigned next_time = 0;

  // idle source between files: 0 zeros, 1 uniform noise of noise_amplitude
  int unsigned idle_mode = 0;
  int unsigned noise_amplitude = 0;

  // rate and faults
  int unsigned valid_percent = 100;
  logic [CHAINS-1:0] drop_next = '0;
  longint unsigned jump_next = 0;
  bit enabled = 1;
  longint unsigned slots = 0;

  // Front end: the word on agc_gain in cycle c reaches the sample of cycle c + agc_latency. The Q14 factor
  // then moves from its value at that sample to the word's table entry over agc_settle samples,
  // f_j = new + (old - new) * max(agc_settle - 1 - j, 0) / agc_settle (truncated), and a sample becomes
  // sat((x * f + 8192) >>> 14). The reference model's front end is the same, so a loaded table keeps
  // both bit-exact.
  int unsigned agc_latency = 64;
  int unsigned agc_settle = 0;
  int unsigned agc_reference = 'h40;
  bit agc_model_on = 1;
  longint gain_factor[256];
  int unsigned gain_steps[CHAINS];
  wire steps_counted;
  int unsigned cycles_in_reset_release = 0;

  // count steps once the words seen by the front end all come from after reset
  always @(posedge clk)
    if (rst_n !== 1'b1) cycles_in_reset_release <= 0;
    else if (cycles_in_reset_release < agc_latency + 4) cycles_in_reset_release <= cycles_in_reset_release + 1;

  assign steps_counted = cycles_in_reset_release >= agc_latency + 4;
  int unsigned hold_violations = 0;
  logic [GAIN_W-1:0] gain_history[CHAINS][HISTORY];
  int unsigned history_index = 0;
  longint factor[CHAINS];
  longint factor_from[CHAINS];
  longint factor_to[CHAINS];
  int unsigned settle_position[CHAINS];
  logic [GAIN_W-1:0] target_word[CHAINS];
  bit target_known[CHAINS];
  logic [GAIN_W-1:0] previous_word[CHAINS];

  // first cycle of the file's samples, for monitors that follow the model's cycle count
  longint unsigned cycle = 0;
  longint unsigned first_file_cycle = 0;
  bit file_started = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    tdata = '0;
    tvalid = '0;
    sample_time = '0;
    for (int w = 0; w < 256; w++) begin
      real db, value;
      int offset;
      offset = w - agc_reference;
      db = 0.5 * offset;
      value = 16384.0 * 10.0 ** (db / 20.0);
      gain_factor[w] = $rtoi(value + 0.5);
    end
    for (int c = 0; c < CHAINS; c++) begin
      gain_steps[c] = 0;
      factor[c] = 16384;
      factor_from[c] = 16384;
      factor_to[c] = 16384;
      settle_position[c] = 0;
      target_known[c] = 1;
      target_word[c] = GAIN_W'(agc_reference);
      previous_word[c] = GAIN_W'(agc_reference);
      for (int h = 0; h < HISTORY; h++) gain_history[c][h] = GAIN_W'(agc_reference);
    end
  end

  // frontend.txt of the model: "latency settle" then "word factor" lines
  function automatic int load_frontend(string path);
    int fd, count, word;
    longint value;
    int unsigned latency, settle;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("ADC: cannot open front-end file %s", path));
      return -1;
    end
    count = -1;
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if (count < 0) begin
        if ($sscanf(line, "%d %d", latency, settle) != 2) fail($sformatf("ADC: unparsed front-end line %s", line));
        agc_latency = latency;
        agc_settle = settle;
        count = 0;
      end else if ($sscanf(line, "%d %d", word, value) == 2 && word >= 0 && word < 256) begin
        gain_factor[word] = value;
        count++;
      end else fail($sformatf("ADC: unparsed front-end line %s", line));
    end
    $fclose(fd);
    if (count != 256) fail($sformatf("ADC: %0d gain factors in %s, expected 256", count, path));
    return count;
  endfunction

  // model vector file: "time valid c0_i c0_q ... c3_i c3_q", decimal, one line a sample slot
  function automatic int load(string path);
    int fd, count, fields;
    string line;
    longint time_value;
    int valid_value;
    int part[2*CHAINS];
    slot_t slot;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("ADC: cannot open sample file %s", path));
      return -1;
    end
    count = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields = $sscanf(line, "%d %d %d %d %d %d %d %d %d %d", time_value, valid_value, part[0], part[1], part[2],
                       part[3], part[4], part[5], part[6], part[7]);
      if (fields != 2 + 2 * CHAINS) begin
        fail($sformatf("ADC: unparsed line in %s: %s", path, line));
        continue;
      end
      slot.stamp = time_value;
      slot.valid = valid_value[CHAINS-1:0];
      for (int k = 0; k < 2 * CHAINS; k++) slot.word[k*ADC_W +: ADC_W] = part[k][ADC_W-1:0];
      slots_left.push_back(slot);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  function automatic int saturate(real value);
    int rounded;
    rounded = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (rounded > MAXV) return MAXV;
    if (rounded < -MAXV - 1) return -MAXV - 1;
    return rounded;
  endfunction

  function automatic int scale(int value, longint f);
    longint product;
    product = (longint'(value) * f + 8192) >>> 14;
    if (product > MAXV) return MAXV;
    if (product < -MAXV - 1) return -MAXV - 1;
    return int'(product);
  endfunction

  function automatic logic [SW-1:0] apply_gain(int chain, logic [SW-1:0] sample);
    int i_part, q_part;
    if (!agc_model_on || factor[chain] == 16384) return sample;
    i_part = scale($signed(sample[ADC_W-1:0]), factor[chain]);
    q_part = scale($signed(sample[SW-1:ADC_W]), factor[chain]);
    return {q_part[ADC_W-1:0], i_part[ADC_W-1:0]};
  endfunction

  function automatic logic [CHAINS*SW-1:0] idle_word();
    logic [CHAINS*SW-1:0] word;
    word = '0;
    if (idle_mode == 1 && noise_amplitude > 0)
      for (int k = 0; k < 2 * CHAINS; k++)
        word[k*ADC_W +: ADC_W] = ADC_W'($signed($urandom_range(2 * noise_amplitude)) - $signed(noise_amplitude));
    return word;
  endfunction

  // gain stage, one step a clock; called from the slot process so that a sample always sees this edge's factor
  function automatic void gain_stage();
    int unsigned slot;
    slot = history_index;
    history_index = (history_index + 1) % HISTORY;
    for (int c = 0; c < CHAINS; c++) begin
      logic [GAIN_W-1:0] delayed;
      gain_history[c][slot] = agc_gain[c*GAIN_W +: GAIN_W];
      delayed = gain_history[c][(slot + HISTORY - (agc_latency > 0 ? agc_latency - 1 : 0)) % HISTORY];
      if (!$isunknown(delayed) && (!target_known[c] || delayed != target_word[c])) begin
        // words from before reset are taken without counting a step
        if (target_known[c] && rst_n === 1'b1 && steps_counted) gain_steps[c]++;
        target_known[c] = 1;
        target_word[c] = delayed;
        factor_from[c] = factor[c];
        factor_to[c] = gain_factor[delayed];
        settle_position[c] = 0;
      end
      if (agc_settle == 0 || settle_position[c] + 1 >= agc_settle) factor[c] = factor_to[c];
      else begin
        longint product;
        product = (factor_from[c] - factor_to[c]) * longint'(agc_settle - 1 - settle_position[c]);
        // truncated toward zero, as the model's
        factor[c] = factor_to[c] + (product >= 0 ? product / agc_settle : -((-product) / agc_settle));
      end
      if (settle_position[c] < agc_settle) settle_position[c]++;
    end
  endfunction

  // the gain word stays put while hold is asserted, except for one move to the armed window's preset
  logic [CHAINS-1:0] hold_before = '0;
  int preset_word[CHAINS];
  bit preset_taken[CHAINS];

  initial
    for (int c = 0; c < CHAINS; c++) begin
      preset_word[c] = -1;
      preset_taken[c] = 0;
    end

  always @(posedge clk) begin
    hold_before <= agc_hold;
    if (rst_n)
      for (int c = 0; c < CHAINS; c++) begin
        logic [GAIN_W-1:0] word, previous;
        word = agc_gain[c*GAIN_W +: GAIN_W];
        previous = previous_word[c];
        previous_word[c] = word;
        if (agc_hold[c] !== 1'b1) preset_taken[c] = 0;
        else if (hold_before[c] === 1'b1 && word !== previous) begin
          if (!preset_taken[c] && preset_word[c] >= 0 && word == GAIN_W'(preset_word[c])) preset_taken[c] = 1;
          else begin
            hold_violations++;
            fail($sformatf("front end: chain %0d gain word moved from %0d to %0d while hold was asserted", c, previous,
                           word));
          end
        end
      end
  end

  // sample slots
  always @(posedge clk) begin
    gain_stage();
    if (enabled && (valid_percent >= 100 || $urandom_range(99) < valid_percent)) begin
      slot_t slot;
      if (slots_left.size() > 0) begin
        slot = slots_left.pop_front();
        if (!file_started) begin
          file_started = 1;
          first_file_cycle = cycle + 1;
        end
        next_time = slot.stamp;
      end else begin
        next_time = next_time + jump_next;
        jump_next = 0;
        slot.stamp = next_time;
        slot.valid = '1;
        slot.word = idle_word();
      end
      for (int c = 0; c < CHAINS; c++) slot.word[c*SW +: SW] = apply_gain(c, slot.word[c*SW +: SW]);
      tdata <= slot.word;
      tvalid <= slot.valid & ~drop_next;
      drop_next = '0;
      sample_time <= slot.stamp;
      next_time = next_time + 1;
      slots++;
    end else begin
      tvalid <= '0;
    end
  end

endmodule
