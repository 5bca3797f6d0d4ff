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
          default:   $fatal(1, "tb_converter: converter.txt key %s", words[0]);
        endcase
      end
      $fclose(fd);
    end
    if (delay < 0 || delay > HISTORY - 8)
      $fatal(1, "tb_converter: delay %0d outside 0 to %0d", delay, HISTORY - 8);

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
    $display("tb_converter: delay %0d samples, gain %0d/%0d, %0d noise cycles", delay, gain_re, gain_im, noise.size());
  end

  // Scale one part and add its noise
  function automatic logic [15:0] convert(logic [15:0] sample, longint gain, logic [15:0] offset, output bit clipped);
    longint scaled = ((longint'($signed(sample)) * gain + 8192) >>> 14) + longint'($signed(offset));
    return sat16(scaled, clipped);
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
        source = 4 * cycle + lane - delay;
        sample = (source < 0) ? 32'h0 : history[source % HISTORY];
        word[32 * lane +: 16] = convert(sample[15:0], gain_re, injected[32 * lane +: 16], clip_re);
        word[32 * lane + 16 +: 16] = convert(sample[31:16], gain_im, injected[32 * lane + 16 +: 16], clip_im);
        flags[lane] = injected[128 + lane] | clip_re | clip_im;
      end
      adc_data <= word;
      adc_ovr <= flags;
    end
  end

endmodule
