// Converter model

module tb_converter (
  input  logic         clk,
  input  logic         active,
  input  int           cycle,
  input  logic [127:0] dac_data,
  output logic [127:0] adc_data,
  output logic [3:0]   adc_ovr,
  output int           errors
);
  import tb_pkg::*;

  localparam int HISTORY = 8192;
  localparam int POLE_BITS = 30;
  localparam int STATE_BITS = 14;
  localparam longint POLE_HALF = 64'sd536870912;
  localparam longint STATE_HALF = 64'sd8192;
  localparam longint STATE_HIGH = 64'sd2147483647;
  localparam longint STATE_LOW = -64'sd2147483648;
  localparam int MISMATCH_PRINTS = 8;

  int             delay;
  longint         gain_re;
  longint         gain_im;
  logic [131:0]   noise[$];
  logic [31:0]    history[HISTORY];
  longint         tap_re[$];
  longint         tap_im[$];
  longint         glitch_first[$];
  longint         glitch_length[$];
  longint         glitch_start_re[$];
  longint         glitch_start_im[$];
  longint         glitch_rotor_re[$];
  longint         glitch_rotor_im[$];
  longint         glitch_re[$];
  longint         glitch_im[$];

  // Plant blocks and the coefficients and state of each plant
  int             plant_count;
  longint         block_cycle[$];
  int             block_plant[$];
  longint         block_pole_re[$];
  longint         block_pole_im[$];
  longint         block_coupling_re[$];
  longint         block_coupling_im[$];
  int             next_block;
  longint         pole_re[];
  longint         pole_im[];
  longint         coupling_re[];
  longint         coupling_im[];
  longint         state_re[];
  longint         state_im[];

  // ADC words of the model and their comparison
  logic [131:0]   adc_words[$];
  longint         adc_compared;
  int             adc_differ;

  // Load the converter settings and the noise sequence
  initial begin
    automatic string dir = case_dir();
    string line;
    string words[$];
    int fd;

    delay = 0;
    gain_re = 16384;
    gain_im = 16384;
    fd = $fopen({dir, "/converter.txt"}, "r");
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) begin
        if (blank_line(line)) continue;
        split_words(line, words);
        if (words.size() < 2) $fatal(1, "tb_converter: converter.txt line %s", line);
        case (words[0])
          "delay":   delay = int'(parse_int(words[1]));
          "gain_re": gain_re = parse_int(words[1]);
          "gain_im": gain_im = parse_int(words[1]);
          "glitch": begin
            if (words.size() != 7) $fatal(1, "tb_converter: converter.txt glitch line %s", line);
            glitch_first.push_back(parse_int(words[1]));
            glitch_length.push_back(parse_int(words[2]));
            glitch_start_re.push_back(parse_int(words[3]));
            glitch_start_im.push_back(parse_int(words[4]));
            glitch_rotor_re.push_back(parse_int(words[5]));
            glitch_rotor_im.push_back(parse_int(words[6]));
            glitch_re.push_back(0);
            glitch_im.push_back(0);
          end
          "tap": begin
            if (words.size() != 3) $fatal(1, "tb_converter: converter.txt tap line %s", line);
            tap_re.push_back(parse_int(words[1]));
            tap_im.push_back(parse_int(words[2]));
          end
          default:   $fatal(1, "tb_converter: converter.txt key %s", words[0]);
        endcase
      end
      $fclose(fd);
    end
    if (delay < 0 || delay > HISTORY - 8 - tap_re.size())
      $fatal(1, "tb_converter: delay %0d outside 0 to %0d", delay, HISTORY - 8 - tap_re.size());
    if (tap_re.size() > 0) $display("tb_converter: %0d channel-gain taps", tap_re.size());

    fd = $fopen({dir, "/noise.hex"}, "r");
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) begin
        if (blank_line(line)) continue;
        split_words(line, words);
        if (words[0].len() != 32 || words.size() < 2)
          $fatal(1, "tb_converter: noise.hex line %0d is malformed", noise.size() + 1);
        noise.push_back({4'(parse_hex(words[1])),
                         64'(parse_hex(words[0].substr(0, 15))),
                         64'(parse_hex(words[0].substr(16, 31)))});
      end
      $fclose(fd);
    end
    $display("tb_converter: delay %0d samples, gain %0d/%0d, %0d noise cycles, %0d tone glitches",
             delay, gain_re, gain_im, noise.size(), glitch_first.size());

    load_plants({dir, "/plant.txt"});
    adc_words.delete();
    fd = $fopen({dir, "/adc.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_converter: cannot open %s/adc.txt", dir);
    while ($fgets(line, fd) > 0) begin
      if (blank_line(line)) continue;
      split_words(line, words);
      if (words.size() != 2 || words[0].len() != 32)
        $fatal(1, "tb_converter: adc.txt line %0d is malformed", adc_words.size() + 1);
      adc_words.push_back({4'(parse_hex(words[1])),
                           64'(parse_hex(words[0].substr(0, 15))),
                           64'(parse_hex(words[0].substr(16, 31)))});
    end
    $fclose(fd);
    $display("tb_converter: %0d plants in %0d blocks, %0d ADC words from the model",
             plant_count, block_cycle.size(), adc_words.size());
  end

  // Load the plant blocks
  // Each block line holds the coefficients of one plant from its cycle on,
  // and the lines come in cycle order.
  function automatic void load_plants(string path);
    string line;
    string words[$];
    int    fd;
    plant_count = 0;
    next_block = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_converter: cannot open %s", path);
    while ($fgets(line, fd) > 0) begin
      if (blank_line(line)) continue;
      split_words(line, words);
      case (words[0])
        "plants": begin
          if (words.size() != 2) $fatal(1, "tb_converter: plant.txt line %s", line);
          plant_count = int'(parse_int(words[1]));
        end
        "plant": begin
          if (words.size() != 4 || parse_int(words[1]) >= longint'(plant_count))
            $fatal(1, "tb_converter: plant.txt line %s", line);
        end
        "block": begin
          if (words.size() != 7 || parse_int(words[2]) < 0 || parse_int(words[2]) >= longint'(plant_count))
            $fatal(1, "tb_converter: plant.txt line %s", line);
          if (block_cycle.size() > 0 && parse_int(words[1]) < block_cycle[$])
            $fatal(1, "tb_converter: plant.txt block at cycle %s is out of order", words[1]);
          block_cycle.push_back(parse_int(words[1]));
          block_plant.push_back(int'(parse_int(words[2])));
          block_pole_re.push_back(parse_int(words[3]));
          block_pole_im.push_back(parse_int(words[4]));
          block_coupling_re.push_back(parse_int(words[5]));
          block_coupling_im.push_back(parse_int(words[6]));
        end
        default: $fatal(1, "tb_converter: plant.txt key %s", words[0]);
      endcase
    end
    $fclose(fd);
    pole_re = new[plant_count];
    pole_im = new[plant_count];
    coupling_re = new[plant_count];
    coupling_im = new[plant_count];
    state_re = new[plant_count];
    state_im = new[plant_count];
    clear_plants();
  endfunction

  // Silence every plant and rewind its blocks
  function automatic void clear_plants();
    next_block = 0;
    for (int k = 0; k < plant_count; k++) begin
      pole_re[k] = 0;
      pole_im[k] = 0;
      coupling_re[k] = 0;
      coupling_im[k] = 0;
      state_re[k] = 0;
      state_im[k] = 0;
    end
  endfunction

  // Take the blocks that start in this cycle
  function automatic void next_coefficients(int now);
    while (next_block < block_cycle.size() && block_cycle[next_block] <= longint'(now)) begin
      int k = block_plant[next_block];
      pole_re[k] = block_pole_re[next_block];
      pole_im[k] = block_pole_im[next_block];
      coupling_re[k] = block_coupling_re[next_block];
      coupling_im[k] = block_coupling_im[next_block];
      next_block++;
    end
  endfunction

  // Limit a plant state to 32 bits
  function automatic longint clamp_state(longint value);
    if (value > STATE_HIGH) return STATE_HIGH;
    if (value < STATE_LOW) return STATE_LOW;
    return value;
  endfunction

  // Pass one sample through every plant
  // Each plant keeps r = sat32(rnd(p r + g x 2^14, 30)) and the sample loses
  // rnd(r, 14) of every plant, as the model's plant.py does.
  function automatic logic [31:0] resonate(logic [31:0] sample, output bit clipped);
    logic [31:0] result;
    longint      x_re;
    longint      x_im;
    longint      sum_re;
    longint      sum_im;
    longint      next_re;
    longint      next_im;
    bit          clip_re;
    bit          clip_im;
    x_re = longint'($signed(sample[15:0]));
    x_im = longint'($signed(sample[31:16]));
    sum_re = 0;
    sum_im = 0;
    for (int k = 0; k < plant_count; k++) begin
      next_re = (pole_re[k] * state_re[k] - pole_im[k] * state_im[k] + coupling_re[k] * (x_re <<< STATE_BITS)
                 - coupling_im[k] * (x_im <<< STATE_BITS) + POLE_HALF) >>> POLE_BITS;
      next_im = (pole_re[k] * state_im[k] + pole_im[k] * state_re[k] + coupling_re[k] * (x_im <<< STATE_BITS)
                 + coupling_im[k] * (x_re <<< STATE_BITS) + POLE_HALF) >>> POLE_BITS;
      state_re[k] = clamp_state(next_re);
      state_im[k] = clamp_state(next_im);
      sum_re += (state_re[k] + STATE_HALF) >>> STATE_BITS;
      sum_im += (state_im[k] + STATE_HALF) >>> STATE_BITS;
    end
    result[15:0] = sat16(x_re - sum_re, clip_re);
    result[31:16] = sat16(x_im - sum_im, clip_im);
    clipped = clip_re | clip_im;
    return result;
  endfunction

  // Check that the run compared every ADC word
  task automatic check_adc_count();
    if (adc_compared < longint'(adc_words.size()) || adc_compared == 0) begin
      errors++;
      $display("ERROR tb_converter: %0d of the model's %0d ADC words compared", adc_compared, adc_words.size());
    end
    $display("tb_converter: %0d ADC words compared, %0d differ", adc_compared, adc_differ);
  endtask

  // Filter one sample through the channel-gain taps
  function automatic logic [31:0] filter(int source, output bit clipped);
    logic [31:0] result;
    longint      sum_re = 0;
    longint      sum_im = 0;
    bit          clip_re;
    bit          clip_im;
    for (int k = 0; k < tap_re.size() && source - k >= 0; k++) begin
      logic [31:0] sample = history[(source - k) % HISTORY];
      sum_re += longint'($signed(sample[15:0])) * tap_re[k] - longint'($signed(sample[31:16])) * tap_im[k];
      sum_im += longint'($signed(sample[15:0])) * tap_im[k] + longint'($signed(sample[31:16])) * tap_re[k];
    end
    result[15:0] = sat16((sum_re + 8192) >>> 14, clip_re);
    result[31:16] = sat16((sum_im + 8192) >>> 14, clip_im);
    clipped = clip_re | clip_im;
    return result;
  endfunction

  // Scale one part and add its noise
  function automatic logic [15:0] convert(logic [15:0] sample, longint gain, longint offset, output bit clipped);
    longint scaled = ((longint'($signed(sample)) * gain + 8192) >>> 14) + offset;
    return sat16(scaled, clipped);
  endfunction

  // Step every tone glitch that covers sample n and return their sum
  // Each term is z(k+1) = rnd(z(k) x rotor, 15), restarted at its first sample.
  function automatic void glitch_sum(longint n, output longint sum_re, output longint sum_im);
    sum_re = 0;
    sum_im = 0;
    for (int g = 0; g < glitch_first.size(); g++) begin
      longint offset = n - glitch_first[g];
      longint next_re;
      if (offset < 0 || offset >= glitch_length[g]) continue;
      if (offset == 0) begin
        glitch_re[g] = glitch_start_re[g];
        glitch_im[g] = glitch_start_im[g];
      end
      sum_re += glitch_re[g];
      sum_im += glitch_im[g];
      next_re = (glitch_re[g] * glitch_rotor_re[g] - glitch_im[g] * glitch_rotor_im[g] + 16384) >>> 15;
      glitch_im[g] = (glitch_re[g] * glitch_rotor_im[g] + glitch_im[g] * glitch_rotor_re[g] + 16384) >>> 15;
      glitch_re[g] = next_re;
    end
  endfunction

  // Drive the ADC word in the middle of each cycle
  // The DAC word of this cycle is settled by the falling edge, so the loop
  // works for any delay, including the lanes of the same cycle.
  always @(negedge clk) begin
    if (!active) begin
      adc_data <= '0;
      adc_ovr <= '0;
      clear_plants();
      adc_compared = 0;
    end else begin
      logic [127:0] word;
      logic [3:0]   flags;
      logic [131:0] injected;
      injected = (cycle < noise.size()) ? noise[cycle] : '0;
      next_coefficients(cycle);
      for (int lane = 0; lane < 4; lane++)
        history[(4 * cycle + lane) % HISTORY] = dac_data[32 * lane +: 32];
      for (int lane = 0; lane < 4; lane++) begin
        int          source;
        logic [31:0] sample;
        bit          clip_re;
        bit          clip_im;
        bit          clip_filter;
        bit          clip_plant;
        longint      extra_re;
        longint      extra_im;
        source = 4 * cycle + lane - delay;
        sample = (source < 0) ? 32'h0 : history[source % HISTORY];
        clip_filter = 1'b0;
        if (tap_re.size() > 0) sample = filter(source, clip_filter);
        clip_plant = 1'b0;
        if (plant_count > 0) sample = resonate(sample, clip_plant);
        glitch_sum(longint'(4 * cycle + lane), extra_re, extra_im);
        extra_re += longint'($signed(injected[32 * lane +: 16]));
        extra_im += longint'($signed(injected[32 * lane + 16 +: 16]));
        word[32 * lane +: 16] = convert(sample[15:0], gain_re, extra_re, clip_re);
        word[32 * lane + 16 +: 16] = convert(sample[31:16], gain_im, extra_im, clip_im);
        flags[lane] = injected[128 + lane] | clip_filter | clip_plant | clip_re | clip_im;
      end
      adc_data <= word;
      adc_ovr <= flags;

      // Compare with the model's ADC word
      if (cycle < adc_words.size()) begin
        adc_compared++;
        if ({flags, word} !== adc_words[cycle]) begin
          adc_differ++;
          errors++;
          if (adc_differ <= MISMATCH_PRINTS)
            $display("ERROR tb_converter: cycle %0d: ADC 0x%032h over-range %h, model 0x%032h over-range %h",
                     cycle, word, flags, adc_words[cycle][127:0], adc_words[cycle][131:128]);
        end
      end
    end
  end

  initial begin
    errors = 0;
    adc_compared = 0;
    adc_differ = 0;
  end

endmodule
