// Channel sum

module tbx_csum
  import tbx_pkg::cfg_t;
  import tbx_pkg::CFG_PRODUCT;
  import tbx_pkg::CHANNELS;
  import tbx_pkg::HEADROOM_BITS;
  import tbx_pkg::LANE_VALUE_BITS;
  import tbx_pkg::SAMPLE_BITS;
  import tbx_pkg::wide_sample_t;
  import tbx_pkg::clamp;
  import tbx_pkg::clips;
  import tbx_pkg::lane_value_t;
  import tbx_pkg::tick_t;
  import tbx_pkg::csum_out_t;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = lane_value_t[CFG.tones/2-1:0],
    parameter type  rsp_t = csum_out_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  tick_t                     tick,
    input  logic  [HEADROOM_BITS-1:0] headroom,
    input  req_t                      lanes,
    output rsp_t                      out
);

  localparam int unsigned LANES = CFG.tones / 2;
  localparam int unsigned LANES_PER_CHANNEL = LANES / CHANNELS;

  // Reduce up to 32 lanes in three stages. The first and last add four terms of under 20 bits,
  // which is faster than one 32-bit add, so that the sum meets the three-sample latency.
  localparam int unsigned FAN_FIRST = 4;
  localparam int unsigned FAN_SECOND = 2;
  localparam int unsigned FAN_THIRD = 4;
  localparam int unsigned COUNT_FIRST = (LANES_PER_CHANNEL + FAN_FIRST - 1) / FAN_FIRST;
  localparam int unsigned COUNT_SECOND = (COUNT_FIRST + FAN_SECOND - 1) / FAN_SECOND;
  localparam int unsigned COUNT_THIRD = (COUNT_SECOND + FAN_THIRD - 1) / FAN_THIRD;

  localparam int unsigned FIRST_BITS = LANE_VALUE_BITS + 2;
  localparam int unsigned SECOND_BITS = FIRST_BITS + 1;
  localparam int unsigned THIRD_BITS = SECOND_BITS + 2;
  localparam int unsigned SUM_BITS = 20;

  logic signed [FIRST_BITS-1:0] first_re[CHANNELS][COUNT_FIRST];
  logic signed [FIRST_BITS-1:0] first_im[CHANNELS][COUNT_FIRST];
  logic signed [SECOND_BITS-1:0] second_re[CHANNELS][COUNT_SECOND];
  logic signed [SECOND_BITS-1:0] second_im[CHANNELS][COUNT_SECOND];
  logic signed [THIRD_BITS-1:0] half_re[CHANNELS];
  logic signed [THIRD_BITS-1:0] half_im[CHANNELS];
  logic signed [THIRD_BITS-1:0] early_re[CHANNELS];
  logic signed [THIRD_BITS-1:0] early_im[CHANNELS];
  logic signed [SUM_BITS-1:0] sum_re[CHANNELS];
  logic signed [SUM_BITS-1:0] sum_im[CHANNELS];
  logic signed [SUM_BITS-1:0] shifted_re[CHANNELS];
  logic signed [SUM_BITS-1:0] shifted_im[CHANNELS];
  logic signed [SAMPLE_BITS-1:0] chan_re[CHANNELS];
  logic signed [SAMPLE_BITS-1:0] chan_im[CHANNELS];
  logic channel_clip[CHANNELS];

  logic sample_clip;
  logic clip;
  logic clip_event;
  logic tick_unused;

  assign tick_unused = ^{tick.count, tick.parity, tick.load};

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    // Add groups of four lanes
    for (genvar j = 0; j < COUNT_FIRST; j++) begin : g_first
      logic signed [FIRST_BITS-1:0] term_re[FAN_FIRST];
      logic signed [FIRST_BITS-1:0] term_im[FAN_FIRST];

      for (genvar k = 0; k < FAN_FIRST; k++) begin : g_term
        if (FAN_FIRST * j + k < LANES_PER_CHANNEL) begin : g_lane
          assign term_re[k] = FIRST_BITS'(lanes[c*LANES_PER_CHANNEL+FAN_FIRST*j+k].re);
          assign term_im[k] = FIRST_BITS'(lanes[c*LANES_PER_CHANNEL+FAN_FIRST*j+k].im);
        end else begin : g_pad
          assign term_re[k] = '0;
          assign term_im[k] = '0;
        end
      end

      always_ff @(posedge clk) begin
        first_re[c][j] <= term_re[0] + term_re[1] + term_re[2] + term_re[3];
        first_im[c][j] <= term_im[0] + term_im[1] + term_im[2] + term_im[3];
      end
    end

    // Add pairs
    for (genvar j = 0; j < COUNT_SECOND; j++) begin : g_second
      logic signed [SECOND_BITS-1:0] term_re[FAN_SECOND];
      logic signed [SECOND_BITS-1:0] term_im[FAN_SECOND];

      for (genvar k = 0; k < FAN_SECOND; k++) begin : g_term
        if (FAN_SECOND * j + k < COUNT_FIRST) begin : g_used
          assign term_re[k] = SECOND_BITS'(first_re[c][FAN_SECOND*j+k]);
          assign term_im[k] = SECOND_BITS'(first_im[c][FAN_SECOND*j+k]);
        end else begin : g_pad
          assign term_re[k] = '0;
          assign term_im[k] = '0;
        end
      end

      always_ff @(posedge clk) begin
        second_re[c][j] <= term_re[0] + term_re[1];
        second_im[c][j] <= term_im[0] + term_im[1];
      end
    end

    // Add the last four into the sum of one cycle
    logic signed [THIRD_BITS-1:0] last_re[FAN_THIRD];
    logic signed [THIRD_BITS-1:0] last_im[FAN_THIRD];

    for (genvar k = 0; k < FAN_THIRD; k++) begin : g_third
      if (k < COUNT_SECOND) begin : g_used
        assign last_re[k] = THIRD_BITS'(second_re[c][k]);
        assign last_im[k] = THIRD_BITS'(second_im[c][k]);
      end else begin : g_pad
        assign last_re[k] = '0;
        assign last_im[k] = '0;
      end
    end

    always_ff @(posedge clk) begin
      half_re[c] <= last_re[0] + last_re[1] + last_re[2] + last_re[3];
      half_im[c] <= last_im[0] + last_im[1] + last_im[2] + last_im[3];
    end

    // Hold the even tones, then add the odd ones
    always_ff @(posedge clk) begin
      if (tick.cs_first) begin
        sum_re[c] <= SUM_BITS'(early_re[c]) + SUM_BITS'(half_re[c]);
        sum_im[c] <= SUM_BITS'(early_im[c]) + SUM_BITS'(half_im[c]);
      end else begin
        early_re[c] <= half_re[c];
        early_im[c] <= half_im[c];
      end
    end

    // Shift by the headroom and saturate
    assign shifted_re[c] = sum_re[c] >>> headroom;
    assign shifted_im[c] = sum_im[c] >>> headroom;

    always_ff @(posedge clk) begin
      if (!tick.cs_first) begin
        chan_re[c] <= clamp(wide_sample_t'(shifted_re[c]));
        chan_im[c] <= clamp(wide_sample_t'(shifted_im[c]));
        channel_clip[c] <= clips(wide_sample_t'(shifted_re[c])) || clips(wide_sample_t'(shifted_im[c]));
      end
    end
  end

  // Flag the clip one channel sample after its sample
  always_comb begin
    sample_clip = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      sample_clip = sample_clip || channel_clip[c];
    end
  end

  // Hold the clip flags low while the time base settles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip <= 1'b0;
      clip_event <= 1'b0;
    end else begin
      if (!tick.cs_first) begin
        clip <= tick.settled && sample_clip;
      end
      clip_event <= tick.settled && !tick.cs_first && sample_clip;
    end
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      out.chan[c].re = chan_re[c];
      out.chan[c].im = chan_im[c];
    end
    out.clip = clip;
    out.clip_event = clip_event;
  end

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_n;

  if (LANES_PER_CHANNEL > FAN_FIRST * FAN_SECOND * FAN_THIRD || COUNT_THIRD != 1) begin : g_shape_check
    $error("tbx_csum: more lanes per channel than the tree takes");
  end

  a_event_in_clip :
  assert property (@(posedge clk) disable iff (checks_off) out.clip_event |-> out.clip)
  else $error("tbx_csum: clip event without clip");

  a_event_once :
  assert property (@(posedge clk) disable iff (checks_off) out.clip_event |=> !out.clip_event)
  else $error("tbx_csum: clip event twice for one index");

  a_clip_steady :
  assert property (@(posedge clk) disable iff (checks_off) !tick.cs_first |-> $stable(out.clip))
  else $error("tbx_csum: clip changed inside a channel sample");

  a_chan_steady :
  assert property (@(posedge clk) disable iff (checks_off) !tick.cs_first |-> $stable(out.chan))
  else $error("tbx_csum: channel sample changed inside a channel sample");

  a_chan_known :
  assert property (@(posedge clk) disable iff (checks_off) tick.settled |-> !$isunknown(out))
  else $error("tbx_csum: unknown output after the pipeline filled");
`endif

endmodule
