// Shared definitions

package tbx_pkg;

  // Configuration
  typedef struct packed {
    int unsigned tones;
    int unsigned taps;
    int unsigned delay_depth;
    int unsigned desc_depth;
    int unsigned event_max;
  } cfg_t;

  // Both builds are declared in each, so one of them is always unused there
  /* verilator lint_off UNUSEDPARAM */
  localparam cfg_t CFG_PRODUCT = '{
      tones: 1024,
      taps: 8,
      delay_depth: 256,
      desc_depth: 4,
      event_max: 256
  };
  localparam cfg_t CFG_SMALL = '{tones: 64, taps: 8, delay_depth: 256, desc_depth: 4, event_max: 16};
  /* verilator lint_on UNUSEDPARAM */

  // Build selected by the file list
`ifdef TBX_SMALL
  localparam cfg_t CFG_BUILD = CFG_SMALL;
`else
  localparam cfg_t CFG_BUILD = CFG_PRODUCT;
`endif

  // Fixed sizes
  localparam int unsigned CHANNELS = 16;
  localparam int unsigned CHANNEL_BITS = 4;
  localparam int unsigned SAMPLES_PER_CYCLE = 4;
  localparam int unsigned DECIMATION = 8;
  localparam int unsigned MAX_TONES = 1024;
  localparam int unsigned TONE_INDEX_BITS = 10;
  localparam int unsigned SAMPLE_BITS = 16;
  localparam int unsigned PHASE_BITS = 16;
  localparam int unsigned WINDOW_BITS = 16;
  localparam int unsigned LANE_VALUE_BITS = 13;
  localparam int unsigned AMP_BITS = 3;
  localparam int unsigned HEADROOM_BITS = 3;
  localparam int unsigned ACC_BITS = 32;
  localparam int unsigned DELAY_BITS = 8;
  localparam int unsigned EPOCH_BITS = 32;
  localparam int unsigned SEQ_BITS = 32;
  localparam int unsigned TIME_BITS = 64;
  localparam int unsigned SWEEP_BITS = 16;
  localparam int unsigned AXIS_BYTES = 16;
  localparam int unsigned AXIS_BITS = 128;
  localparam int unsigned APB_ADDR_BITS = 16;
  localparam int unsigned APB_DATA_BITS = 32;

  // Window limits
  localparam int unsigned N_MIN = 1024;
  localparam int unsigned N_MAX = 65535;
  localparam int unsigned N_RESET = 65520;

  // Loop timing in channel samples
  localparam int unsigned LAT_TONE = 6;
  localparam int unsigned LAT_CSUM = 3;
  localparam int unsigned LAT_SYNTH = 8;
  localparam int unsigned LAT_LOOPBACK = 1;
  localparam int unsigned LAT_ANLY = 10;
  localparam int unsigned DELAY_MIN = LAT_TONE + LAT_CSUM + LAT_SYNTH + LAT_LOOPBACK + LAT_ANLY;
  localparam int unsigned DELAY_MAX = 255;
  localparam int unsigned DELAY_RESET = 44;
  localparam int unsigned FLAG_REACH_BEFORE = 40;
  localparam int unsigned FLAG_REACH_AFTER = 36;
  localparam int unsigned COMMAND_LEAD = 4;
  localparam int unsigned START_GUARD = 2;
  localparam int unsigned STAGE_PIPE = 40;
  localparam int unsigned SETTLE_SAMPLES = 64;

  // Output path timing in cycles
  localparam int unsigned LAT_QMON = 10;

  // Resonance tracking
  // TRACK_LEAD counts cycles from the first cycle of a drain to the cycle that asks for a
  // tracking pass, beyond the T / 2 cycles of the drain itself.
  localparam int unsigned TRACK_LEAD = 24;
  localparam int unsigned LAT_TRACK = 11;
  localparam int unsigned TRACK_COUNT_BITS = 4;
  localparam int unsigned TRACK_OFFSET_BITS = 11;
  localparam int unsigned TRACK_ESTIMATE_BITS = 20;
  localparam int unsigned TRACK_ERROR_BITS = 16;
  localparam int unsigned TRACK_ERROR_SHIFT = 14;
  localparam int unsigned ETA_BITS = 16;
  localparam int unsigned TRACK_BOUND_BITS = 10;
  localparam int unsigned RECORD_OFFSET_BITS = 16;

  // Photon-pulse capture
  // tbx_track hands the measurement of a drained pair to tbx_pulse STAGE_MEASURE cycles after the
  // pair left the dump registers, and takes its pulse bits PULSE_LEAD cycles after that.
  // tbx_pulse hands the events of a pair to the event store STAGE_EVENT cycles after it left.
  localparam int unsigned STAGE_MEASURE = 8;
  localparam int unsigned PULSE_LEAD = 2;
  localparam int unsigned STAGE_EVENT = 12;
  localparam int unsigned MEASURE_BITS = 20;
  localparam int unsigned BASELINE_FRACTION_BITS = 12;
  localparam int unsigned BASELINE_BITS = 32;
  localparam int unsigned THRESHOLD_BITS = 16;
  localparam int unsigned PULSE_COUNT_BITS = 8;
  localparam int unsigned PEAK_BITS = 16;
  localparam int unsigned AREA_BITS = 32;
  localparam int unsigned EVENT_SEQ_BITS = 16;
  localparam int unsigned HISTORY_BITS = 8;
  localparam int unsigned COINCIDENCE_BITS = 12;
  localparam int unsigned EVENT_COUNT_BITS = 16;
  localparam int unsigned GAIN_SHIFT_MAX = 12;
  localparam int unsigned LENGTH_MIN = 2;

  // Square-wave excitation and crest-factor control
  // SQUARE_LEVEL is the level L of a square tone before the amplitude shift. The crest meter's
  // results of a window leave the meter CREST_REPORT_LEAD channel samples after the index of the
  // window's finish (s + N), in the second cycle of that channel sample.
  localparam int unsigned SQUARE_LEVEL = 24;
  localparam int unsigned SEED_BITS = 32;
  localparam int unsigned CREST_PEAK_BITS = 20;
  localparam int unsigned CREST_POWER_BITS = 50;
  localparam int unsigned CREST_COUNT_BITS = 20;
  localparam int unsigned CREST_SATS_BITS = CREST_COUNT_BITS + 1;
  localparam int unsigned CREST_REPORT_LEAD = 23;
  localparam int unsigned PRESAT_BITS = 20;
  localparam int unsigned SEARCH_COUNT_BITS = 5;
  localparam int unsigned SEARCH_MAX = 16;
  localparam int unsigned SEARCH_INDEX_BITS = 4;

  // Flag byte
  localparam int unsigned FLAG_OVERRANGE = 0;
  localparam int unsigned FLAG_CLIP = 1;
  localparam int unsigned FLAG_RECONFIG = 2;
  localparam int unsigned FLAG_SATURATED = 3;
  localparam int unsigned FLAG_GLITCH = 4;
  localparam int unsigned FLAG_SUBSTITUTED = 5;
  localparam int unsigned FLAG_WARMUP = 6;
  localparam int unsigned FLAG_RETUNE = 7;

  // Input select
  typedef enum logic [1:0] {
    INPUT_ADC = 2'd0,
    INPUT_LOOPBACK = 2'd1,
    INPUT_SUM = 2'd2
  } input_sel_e;

  // Sequencer state
  typedef enum logic [1:0] {
    SEQ_IDLE = 2'd0,
    SEQ_RUNNING = 2'd1,
    SEQ_STOPPING = 2'd2
  } seq_state_e;

  // Tracking mode
  typedef enum logic [1:0] {
    TRACK_OFF  = 2'd0,
    TRACK_RUN  = 2'd1,
    TRACK_HOLD = 2'd2
  } track_mode_e;

  // Capture output select
  typedef enum logic [1:0] {
    OUTPUT_WINDOWS = 2'd0,
    OUTPUT_BOTH    = 2'd1,
    OUTPUT_EVENTS  = 2'd2
  } output_sel_e;

  // Capture phase of a tone
  typedef enum logic [1:0] {
    PHASE_WARMUP  = 2'd0,
    PHASE_IDLE    = 2'd1,
    PHASE_ACTIVE  = 2'd2,
    PHASE_HOLDOFF = 2'd3
  } capture_phase_e;

  // Capture setting of a window, taken at its start
  typedef struct packed {
    logic        on;
    output_sel_e output_sel;
  } capture_tag_t;

  // Excitation mode
  typedef enum logic {
    EXCITE_SINE   = 1'b0,
    EXCITE_SQUARE = 1'b1
  } excite_e;

  // Phase plan: dither every tone's offset from the seed when enabled
  typedef struct packed {
    logic                 enable;
    logic [SEED_BITS-1:0] seed;
  } plan_t;

  // Samples
  typedef struct packed {
    logic signed [SAMPLE_BITS-1:0] im;
    logic signed [SAMPLE_BITS-1:0] re;
  } cplx_t;

  typedef cplx_t [SAMPLES_PER_CYCLE-1:0] conv_word_t;
  typedef cplx_t [CHANNELS-1:0] chan_word_t;

  // Saturate to a sample
  localparam int unsigned WIDE_SAMPLE_BITS = 32;
  typedef logic signed [WIDE_SAMPLE_BITS-1:0] wide_sample_t;

  localparam wide_sample_t SAMPLE_MAX = wide_sample_t'((1 << (SAMPLE_BITS - 1)) - 1);
  localparam wide_sample_t SAMPLE_MIN = -wide_sample_t'(1 << (SAMPLE_BITS - 1));

  function automatic logic clips(input wide_sample_t value);
    return (value > SAMPLE_MAX) || (value < SAMPLE_MIN);
  endfunction

  function automatic logic signed [SAMPLE_BITS-1:0] clamp(input wide_sample_t value);
    if (value > SAMPLE_MAX) begin
      return SAMPLE_BITS'(SAMPLE_MAX);
    end
    if (value < SAMPLE_MIN) begin
      return SAMPLE_BITS'(SAMPLE_MIN);
    end
    return SAMPLE_BITS'(value);
  endfunction

  typedef struct packed {
    logic signed [LANE_VALUE_BITS-1:0] im;
    logic signed [LANE_VALUE_BITS-1:0] re;
  } lane_value_t;

  // Reference signs of one tone, set when negative
  typedef struct packed {
    logic sin_neg;
    logic cos_neg;
  } ref_sign_t;

  typedef struct packed {
    logic clip;
    logic abort_win;
    logic start;
    logic finish;
  } sideband_t;

  // Time base, registered in tbx_time
  // load marks the first cycle on a loaded count, and settled is low for the first
  // SETTLE_SAMPLES channel samples after reset and after every load
  typedef struct packed {
    logic [TIME_BITS-1:0] count;
    logic                 cs_first;
    logic                 parity;
    logic                 load;
    logic                 settled;
  } tick_t;

  // Generator control for the index of the current channel sample
  // track_land marks a tracking landing, which keeps N however the pending N is set
  typedef struct packed {
    logic track_land;
    logic run;
    logic win_start;
    logic land;
    sideband_t marker;
  } gen_ctl_t;

  // Staging write to the lane staged registers
  typedef struct packed {
    logic                       valid;
    logic [TONE_INDEX_BITS-1:0] tone;
    logic [PHASE_BITS-1:0]      wq;
    logic [WINDOW_BITS-1:0]     wr;
    logic [PHASE_BITS-1:0]      offset;
    logic [AMP_BITS-1:0]        amp;
    logic                       enable;
  } stage_wr_t;

  // excite: mode in force for the generator index of the current channel sample, held through it
  typedef struct packed {
    logic [WINDOW_BITS-1:0] n_pending;
    logic [DELAY_BITS-1:0]  delay;
    logic                   delay_wr;
    excite_e                excite;
  } tone_cfg_t;

  // Front end settings
  typedef struct packed {
    input_sel_e         input_sel;
    logic               dc_enable;
    logic               dc_freeze;
    logic [3:0]         dc_shift;
    logic               iq_enable;
    logic signed [15:0] iq_gain;
    logic signed [15:0] iq_phase;
  } fe_cfg_t;

  typedef struct packed {
    logic signed [31:0] dc_re;
    logic signed [31:0] dc_im;
  } fe_status_t;

  // Tracking fields of a window start
  // track: the loop is on for the window, so its frame has record format 1
  // land: a tracking landing happened at this start
  // clear: a host landing or the return to OFF happened at this start
  typedef struct packed {
    logic                        track;
    logic [TRACK_COUNT_BITS-1:0] count;
    logic                        land;
    logic                        clear;
  } track_tag_t;

  // Window descriptor
  typedef struct packed {
    logic [EPOCH_BITS-1:0]  epoch;
    logic [WINDOW_BITS-1:0] n;
    logic [TIME_BITS-1:0]   timestamp;
    logic [SWEEP_BITS-1:0]  sweep;
    logic                   first;
    track_tag_t             tag;
    capture_tag_t           capture;
  } desc_t;

  // Frame header as handed to the output path
  typedef struct packed {
    logic [SEQ_BITS-1:0]    seq;
    logic [EPOCH_BITS-1:0]  epoch;
    logic [TIME_BITS-1:0]   timestamp;
    logic [WINDOW_BITS-1:0] n;
    logic [7:0]             win_flags;
    logic [SWEEP_BITS-1:0]  sweep;
    logic                   first;
    logic                   format;
    capture_tag_t           capture;
  } frame_hdr_t;

  // Tone record stream
  typedef struct packed {
    logic                                 valid;
    logic                                 first;
    logic                                 last;
    frame_hdr_t                           hdr;
    logic signed [ACC_BITS-1:0]           i;
    logic signed [ACC_BITS-1:0]           q;
    logic [7:0]                           flags;
    logic signed [RECORD_OFFSET_BITS-1:0] offset;
    logic                                 pulse;
  } rec_t;

  // Dumped accumulators of one tone
  typedef struct packed {
    logic                       sat;
    logic signed [ACC_BITS-1:0] q;
    logic signed [ACC_BITS-1:0] i;
  } acc_result_t;

  // Window as seen by the loop when its drain starts, or when it is discarded
  // after_land: the start carried by the window's finish is a tracking landing
  typedef struct packed {
    track_tag_t tag;
    logic       after_land;
    logic [2:0] win_flags;
  } track_win_t;

  // Drain to the loop, pair k (tones 2k and 2k + 1) in the k-th cycle of the drain
  typedef struct packed {
    logic        valid;
    logic        first;
    logic        last;
    track_win_t  win;
    acc_result_t high;
    acc_result_t low;
  } drain_pair_t;

  typedef struct packed {
    logic                                 pulse;
    logic                                 retune;
    logic signed [RECORD_OFFSET_BITS-1:0] offset;
    acc_result_t                          acc;
  } track_result_t;

  // Loop to the result buffer
  typedef struct packed {
    logic          valid;
    logic          first;
    logic          last;
    track_result_t high;
    track_result_t low;
  } track_pair_t;

  // Window discarded by an abort or a counter load
  typedef struct packed {
    logic       valid;
    track_win_t win;
  } track_discard_t;

  // Loop settings
  typedef struct packed {
    logic [4:0]                  scale;
    logic [3:0]                  gain;
    logic [TRACK_BOUND_BITS-1:0] bound;
    logic [15:0]                 outlier_limit;
    logic [7:0]                  outlier_runs;
    logic [7:0]                  step;
    logic [7:0]                  hysteresis;
  } track_cfg_t;

  // Register file to loop
  // hold: a host change or the return to OFF is pending
  // cancel: a commit or the return to OFF completes in this cycle
  // pass_read: the tracking pass asks for the decided offset of pass_tone
  // region_*: access to the per-tone region, word 0 to 3 of a tone
  typedef struct packed {
    track_mode_e                mode;
    track_cfg_t                 cfg;
    logic                       hold;
    logic                       cancel;
    logic                       pass_read;
    logic [TONE_INDEX_BITS-1:0] pass_tone;
    logic                       region_access;
    logic                       region_write;
    logic [TONE_INDEX_BITS-1:0] region_tone;
    logic [1:0]                 region_word;
    logic [APB_DATA_BITS-1:0]   region_wdata;
  } track_ctl_t;

  // Loop to register file
  // pass_offset: decided offset of the tone asked for two cycles before
  // region_done: the region access completes in this cycle, with its read data
  // outliers, reacquires, bound_hits: records counted in this cycle, 0 to 2 each
  typedef struct packed {
    logic                                request;
    logic signed [TRACK_OFFSET_BITS-1:0] pass_offset;
    logic                                region_done;
    logic [APB_DATA_BITS-1:0]            region_rdata;
    logic                                in_flight;
    logic                                lockout;
    logic [1:0]                          outliers;
    logic [1:0]                          reacquires;
    logic [1:0]                          bound_hits;
  } track_status_t;

  // Loop to capture, one pair STAGE_MEASURE cycles after it left the dump registers
  // meas: 256 p + e of the tone, retune: the record carries bit 7
  typedef struct packed {
    logic                           retune;
    logic signed [MEASURE_BITS-1:0] meas;
  } pulse_meas_t;

  typedef struct packed {
    logic        valid;
    pulse_meas_t high;
    pulse_meas_t low;
  } pulse_in_t;

  // Capture to loop, PULSE_LEAD cycles after the measurement: the records are pulse records
  typedef struct packed {
    logic valid;
    logic high;
    logic low;
  } pulse_bits_t;

  // One event as the capture unit emits it
  typedef struct packed {
    logic [TONE_INDEX_BITS-1:0]       tone;
    logic [EVENT_SEQ_BITS-1:0]        trigger_seq;
    logic [PULSE_COUNT_BITS-1:0]      length;
    logic [PULSE_COUNT_BITS-1:0]      peak_pos;
    logic                             truncated;
    logic                             flagged;
    logic                             retuned;
    logic [PEAK_BITS-1:0]             peak;
    logic [AREA_BITS-1:0]             area;
    logic signed [BASELINE_BITS-1:0]  baseline;
  } event_t;

  // Capture to event store, one drained pair a cycle, pair markers for every drained window
  // triggers: records of the pair that triggered, 0 to 2
  typedef struct packed {
    logic       valid;
    logic       first;
    logic       last;
    logic [1:0] triggers;
    logic       low_valid;
    logic       high_valid;
    event_t     low;
    event_t     high;
  } event_pair_t;

  // Capture settings, taken at each drain start
  typedef struct packed {
    logic                        negative;
    logic                        veto;
    logic [3:0]                  gain;
    logic [3:0]                  end_shift;
    logic [PULSE_COUNT_BITS-1:0] holdoff;
    logic [PULSE_COUNT_BITS-1:0] max_length;
    logic [PULSE_COUNT_BITS-1:0] warmup;
    logic [COINCIDENCE_BITS-1:0] coincidence;
  } capture_cfg_t;

  // Register file to capture: settings and the per-tone capture region, word 0 to 3 of a tone
  typedef struct packed {
    capture_cfg_t               cfg;
    logic                       region_access;
    logic                       region_write;
    logic [TONE_INDEX_BITS-1:0] region_tone;
    logic [1:0]                 region_word;
    logic [APB_DATA_BITS-1:0]   region_wdata;
  } capture_ctl_t;

  // Capture to register file
  // aborted: pulses aborted by a clearing window, counted in one cycle
  typedef struct packed {
    logic                       region_done;
    logic [APB_DATA_BITS-1:0]   region_rdata;
    logic [1:0]                 triggers;
    logic [1:0]                 truncated;
    logic [TONE_INDEX_BITS:0]   aborted;
  } capture_status_t;

  // Event store to register file, each a count of this cycle
  typedef struct packed {
    logic       sent;
    logic [1:0] lost;
    logic       vetoed;
    logic       coincident;
    logic       drop;
  } event_status_t;

  // Header of an event frame
  typedef struct packed {
    frame_hdr_t                  hdr;
    logic [EVENT_COUNT_BITS-1:0] events;
    logic [EVENT_COUNT_BITS-1:0] lost;
    logic [EVENT_COUNT_BITS-1:0] vetoed;
    logic [EVENT_COUNT_BITS-1:0] triggers;
  } event_hdr_t;

  // Event frame stream to the frame builder
  // head carries the header, and each later item with beat set carries one event in its
  // 16-byte layout; last marks the final item, which is the head for an empty frame
  typedef struct packed {
    logic                 valid;
    logic                 head;
    logic                 last;
    event_hdr_t           hdr;
    logic [AXIS_BITS-1:0] beat;
  } event_stream_t;

  // Sequencer requests and status
  typedef struct packed {
    logic                   start;
    logic                   stop;
    logic                   change_ready;
    logic                   change_new_n;
    logic [WINDOW_BITS-1:0] n_pending;
    logic [SWEEP_BITS-1:0]  sweep_pending;
    logic                   settings_ready;
    logic [DELAY_BITS-1:0]  delay;
    logic                   change_track;
    logic                   change_off;
    logic                   change_cancel;
    logic                   track_on_next;
    capture_tag_t           capture_next;
  } time_req_t;

  typedef struct packed {
    seq_state_e             state;
    logic                   start_allowed;
    logic                   win_start;
    logic                   landed;
    logic                   settings_landed;
    logic [EPOCH_BITS-1:0]  epoch;
    logic [WINDOW_BITS-1:0] n_active;
    logic [SWEEP_BITS-1:0]  sweep_active;
    logic [TIME_BITS-1:0]   count;
    logic                   track_landed;
    logic                   track_on;
    capture_tag_t           capture;
    logic                   load;
  } time_rsp_t;

  // Sweep sequencer interface
  typedef struct packed {
    logic                   go;
    logic                   stop;
    logic [SWEEP_BITS-1:0]  step;
    logic [SWEEP_BITS-1:0]  windows;
    logic [SWEEP_BITS-1:0]  steps;
    logic                   end_return;
    logic [WINDOW_BITS-1:0] n;
    logic                   win_start;
    logic                   landed;
    logic                   staged;
  } sweep_req_t;

  typedef struct packed {
    logic                   running;
    logic                   pass;
    logic                   cancel;
    logic                   hold;
    logic [WINDOW_BITS-1:0] offset;
    logic [SWEEP_BITS-1:0]  index;
    logic                   late;
  } sweep_rsp_t;

  // Settings interface
  // track: the loop setting, on for RUN or HOLD; track_clear: the return to OFF lands
  typedef struct packed {
    logic                     write_headroom;
    logic                     write_control;
    logic                     write_gain;
    logic                     write_phase;
    logic                     write_track;
    logic                     write_capture;
    logic                     write_excite;
    logic [HEADROOM_BITS-1:0] headroom;
    fe_cfg_t                  fields;
    logic                     track;
    logic                     track_clear;
    capture_tag_t             capture;
    excite_e                  excite;
    seq_state_e               state;
    logic                     landed;
    logic                     cs_first;
    logic [DELAY_BITS-1:0]    delay;
  } settings_req_t;

  typedef struct packed {
    logic [HEADROOM_BITS-1:0] headroom_written;
    fe_cfg_t                  fe_written;
    logic                     track_written;
    capture_tag_t             capture_written;
    excite_e                  excite_written;
    logic                     excite_held;
    logic                     pending;
    logic [HEADROOM_BITS-1:0] headroom;
    fe_cfg_t                  fe_cfg;
    logic                     track;
    capture_tag_t             capture;
    excite_e                  excite;
  } settings_rsp_t;

  typedef struct packed {
    logic  push;
    desc_t desc;
  } desc_push_t;

  // Counter events, one pulse per counted occurrence
  typedef struct packed {
    logic csum_clip;
    logic synth_clip;
    logic overrange;
    logic drop;
    logic win_abort;
    logic frame;
    logic saturated;
  } events_t;

  // APB4 slave
  typedef struct packed {
    logic                     psel;
    logic                     penable;
    logic                     pwrite;
    logic [APB_ADDR_BITS-1:0] paddr;
    logic [APB_DATA_BITS-1:0] pwdata;
    logic [3:0]               pstrb;
    logic [2:0]               pprot;
  } apb_req_t;

  typedef struct packed {
    logic [APB_DATA_BITS-1:0] prdata;
    logic                     pready;
    logic                     pslverr;
  } apb_rsp_t;

  // AXI4-Stream master
  typedef struct packed {
    logic [AXIS_BITS-1:0]  tdata;
    logic [AXIS_BYTES-1:0] tkeep;
    logic                  tlast;
    logic                  tvalid;
  } axis_t;

  // Front end to analysis bank, owned by those two units
  typedef struct packed {
    conv_word_t                   x;
    logic [SAMPLES_PER_CYCLE-1:0] ovr;
    logic                         first;
    logic                         parity;
  } fe_out_t;

  // Analysis bank to demodulators
  typedef struct packed {
    chan_word_t chan;
    logic       ovr;
  } anly_out_t;

  // Channel sum to synthesis bank
  typedef struct packed {
    chan_word_t chan;
    logic       clip;
    logic       clip_event;
  } csum_out_t;

  // Synthesis bank outputs
  typedef struct packed {
    conv_word_t dac;
    conv_word_t loopback;
    logic       clip;
    logic       clip_event;
  } synth_out_t;

  // Synthesis bank output samples before the output saturation, for the crest meter
  typedef struct packed {
    logic signed [PRESAT_BITS-1:0] im;
    logic signed [PRESAT_BITS-1:0] re;
  } presat_t;

  typedef struct packed {presat_t [SAMPLES_PER_CYCLE-1:0] y;} crest_tap_t;

  // Crest meter to register file: the results of one reported window, with report set in the
  // cycle in which they are valid (held until the next report)
  typedef struct packed {
    logic                        report;
    logic [31:0]                 time_lo;
    logic [CREST_PEAK_BITS-1:0]  peak;
    logic [CREST_POWER_BITS-1:0] power;
    logic [CREST_COUNT_BITS-1:0] dac_sats;
    logic [CREST_COUNT_BITS-1:0] csum_sats;
  } crest_report_t;

  // Search sequencer, beside the sweep sequencer in the change control
  // go: an accepted GO with its count and base; stop: STOP, an accepted engine stop or restart,
  // or a counter load; measure_time: timestamp of a window start that the search may measure
  typedef struct packed {
    logic                         go;
    logic                         stop;
    logic [SEARCH_COUNT_BITS-1:0] count;
    logic [SEED_BITS-1:0]         base;
    logic                         win_start;
    logic                         landed;
    logic [31:0]                  start_time;
    logic                         staged;
    crest_report_t                report;
  } search_req_t;

  // pass: start the staging pass of a plan change with the plan in seed, now
  // hold: the staged candidate waits for its window slot
  typedef struct packed {
    logic                         running;
    logic                         done;
    logic                         ended;
    logic                         pass;
    logic [SEED_BITS-1:0]         seed;
    logic                         hold;
    logic [SEARCH_COUNT_BITS-1:0] measured;
    logic [SEARCH_INDEX_BITS-1:0] best_index;
    logic [SEED_BITS-1:0]         best_seed;
    logic [CREST_PEAK_BITS-1:0]   best_peak;
    logic [CREST_SATS_BITS-1:0]   best_sats;
  } search_rsp_t;

  // Crest page to change control
  // write_excite: an accepted EXCITATION write; search_go: an accepted GO
  typedef struct packed {
    logic                         write_excite;
    excite_e                      excite;
    plan_t                        plan_next;
    logic                         search_go;
    logic                         search_stop;
    logic [SEARCH_COUNT_BITS-1:0] search_count;
    logic [SEED_BITS-1:0]         search_base;
  } crest_page_ctl_t;

  // Error bits of the ERROR register
  localparam int unsigned ERROR_BITS = 8;
  localparam int unsigned ERR_N_ILLEGAL = 0;
  localparam int unsigned ERR_COMMIT = 1;
  localparam int unsigned ERR_START = 2;
  localparam int unsigned ERR_TABLE = 3;
  localparam int unsigned ERR_DELAY = 4;
  localparam int unsigned ERR_VALUE = 5;
  localparam int unsigned ERR_ADDRESS = 6;
  localparam int unsigned ERR_SWEEP = 7;

  // Register page of a unit, answered in the access cycle
  localparam int unsigned PAGE_OFFSET_BITS = 7;

  typedef struct packed {
    logic                        access;
    logic                        write;
    logic [PAGE_OFFSET_BITS-1:0] offset;
    logic [APB_DATA_BITS-1:0]    wdata;
  } page_req_t;

  typedef struct packed {
    logic [APB_DATA_BITS-1:0] rdata;
    logic [ERROR_BITS-1:0]    fail;
  } page_rsp_t;

  // Quality monitor settings and events
  typedef struct packed {
    logic       enable;
    logic       substitute;
    logic [3:0] k;
    logic [3:0] mean_shift;
    logic [3:0] var_shift;
    logic [7:0] warmup;
    logic [7:0] restart;
  } mon_cfg_t;

  typedef struct packed {logic glitch;} mon_events_t;

  // PPS settings, status and the discard of windows at a counter load
  typedef struct packed {
    logic                 enable;
    logic                 arm;
    logic                 disarm;
    logic [15:0]          min_width;
    logic [31:0]          period;
    logic [15:0]          tolerance;
    logic [7:0]           miss_limit;
    logic [TIME_BITS-1:0] load_time;
  } pps_cfg_t;

  typedef struct packed {
    logic                 locked;
    logic                 armed;
    logic [TIME_BITS-1:0] capture;
    logic                 qualified;
    logic                 runt;
    logic                 outside;
    logic                 missing;
    logic                 reacquire;
  } pps_status_t;

  // Counter load: discard the windows in flight, then ignore the sideband for a while
  typedef struct packed {
    logic load;
    logic discard;
    logic hold;
  } time_flush_t;

  // Frame length in beats, for record format 0 (9 bytes) and 1 (12 bytes)
  function automatic int unsigned frame_beats(int unsigned tones);
    return 2 + (9 * tones) / AXIS_BYTES + 1;
  endfunction

  function automatic int unsigned frame_beats_tracked(int unsigned tones);
    return 2 + (12 * tones) / AXIS_BYTES + 1;
  endfunction

  // Longest event frame
  function automatic int unsigned event_frame_beats(int unsigned events);
    return 2 + events + 1;
  endfunction

endpackage
