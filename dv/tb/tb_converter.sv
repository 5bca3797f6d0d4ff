// Converter model

module tb_converter (
  input  logic         clk,
  input  logic         active,
  input  int           cycle,
  input  logic [127:0] dac_data,
  output logic [127:0] adc_data,
  output logic [3:0]   adc_ovr
);
  import tb_pkg::*;

  localparam int HISTORY = 8192;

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
  end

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
    end else begin
      logic [127:0] word;
      logic [3:0]   flags;
      logic [131:0] injected;
      injected = (cycle < noise.size()) ? noise[cycle] : '0;
      for (int lane = 0; lane < 4; lane++)
        history[(4 * cycle + lane) % HISTORY] = dac_data[32 * lane +: 32];
      for (int lane = 0; lane < 4; lane++) begin
        int          source;
        logic [31:0] sample;
        bit          clip_re;
        bit          clip_im;
        bit          clip_filter;
        longint      extra_re;
        longint      extra_im;
        source = 4 * cycle + lane - delay;
        sample = (source < 0) ? 32'h0 : history[source % HISTORY];
        clip_filter = 1'b0;
        if (tap_re.size() > 0) sample = filter(source, clip_filter);
        glitch_sum(longint'(4 * cycle + lane), extra_re, extra_im);
        extra_re += longint'($signed(injected[32 * lane +: 16]));
        extra_im += longint'($signed(injected[32 * lane + 16 +: 16]));
        word[32 * lane +: 16] = convert(sample[15:0], gain_re, extra_re, clip_re);
        word[32 * lane + 16 +: 16] = convert(sample[31:16], gain_im, extra_im, clip_im);
        flags[lane] = injected[128 + lane] | clip_filter | clip_re | clip_im;
      end
      adc_data <= word;
      adc_ovr <= flags;
    end
  end

endmodule
