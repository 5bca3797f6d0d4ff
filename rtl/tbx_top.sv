// Readout engine top level

module tbx_top
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_BUILD
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic       [APB_ADDR_BITS-1:0] paddr,
    input  logic       [APB_DATA_BITS-1:0] pwdata,
    input  logic       [              3:0] pstrb,
    input  logic       [              2:0] pprot,
    output logic       [APB_DATA_BITS-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output conv_word_t                     dac_data,
    input  conv_word_t                     adc_data,
    input  logic       [              3:0] adc_ovr,
    output logic       [    AXIS_BITS-1:0] axis_tdata,
    output logic       [   AXIS_BYTES-1:0] axis_tkeep,
    output logic                           axis_tlast,
    output logic                           axis_tvalid,
    input  logic                           axis_tready,
    input  logic                           pps
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned LANES = TONES / 2;

  // Tone-count dependent buses
  typedef lane_value_t [LANES-1:0] lanes_t;

  typedef struct packed {
    ref_sign_t [TONES-1:0] sign;
    sideband_t             sideband;
  } refs_t;

  logic                           rst_sync_n;
  apb_req_t                       apb_req;
  apb_rsp_t                       apb_rsp;
  tick_t                          tick;
  gen_ctl_t                       gen_ctl;
  time_req_t                      time_req;
  time_rsp_t                      time_rsp;
  desc_push_t                     desc_push;
  stage_wr_t                      stage_wr;
  tone_cfg_t                      tone_cfg;
  logic       [HEADROOM_BITS-1:0] headroom;
  fe_cfg_t                        fe_cfg;
  fe_status_t                     fe_status;
  events_t                        events;
  lanes_t                         lane_values;
  refs_t                          refs;
  csum_out_t                      csum_out;
  synth_out_t                     synth_out;
  fe_out_t                        fe_out;
  logic                           fe_ovr_event;
  anly_out_t                      anly_out;
  logic                           frame_ready;
  logic                           frame_take;
  rec_t                           demod_rec;
  rec_t                           qmon_rec;
  logic                           drop_event;
  logic                           abort_event;
  logic                           saturated_event;
  logic                           frame_event;
  axis_t                          axis;
  mon_cfg_t                       mon_cfg;
  mon_events_t                    mon_events;
  pps_cfg_t                       pps_cfg;
  pps_status_t                    pps_status;
  time_flush_t                    time_flush;
  logic                           drain_soon;
  drain_pair_t                    drain;
  track_pair_t                    track_pair;
  track_discard_t                 track_discard;
  track_ctl_t                     track_ctl;
  track_status_t                  track_status;
  frame_hdr_t                     drain_hdr;
  frame_hdr_t                     frame_hdr;
  pulse_in_t                      pulse_in;
  pulse_bits_t                    pulse_bits;
  event_pair_t                    event_pair;
  logic                           drain_start;
  capture_ctl_t                   capture_ctl;
  capture_status_t                capture_status;
  event_status_t                  event_status;
  logic                           event_ready;
  logic       [     SEQ_BITS-1:0] event_seq;
  logic                           event_take;
  event_stream_t                  event_stream;
  crest_tap_t                     crest_tap;
  crest_report_t                  crest_report;

  // Reset release
  tbx_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Control
  assign apb_req = '{
          psel: psel,
          penable: penable,
          pwrite: pwrite,
          paddr: paddr,
          pwdata: pwdata,
          pstrb: pstrb,
          pprot: pprot
      };
  assign prdata = apb_rsp.prdata;
  assign pready = apb_rsp.pready;
  assign pslverr = apb_rsp.pslverr;

  assign events = '{
          csum_clip: csum_out.clip_event,
          synth_clip: synth_out.clip_event,
          overrange: fe_ovr_event,
          drop: drop_event,
          win_abort: abort_event,
          frame: frame_event,
          saturated: saturated_event
      };

  tbx_regs #(
      .CFG  (CFG),
      .req_t(apb_req_t),
      .rsp_t(apb_rsp_t)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .apb_req  (apb_req),
      .apb_rsp  (apb_rsp),
      .time_req (time_req),
      .time_rsp (time_rsp),
      .stage_wr (stage_wr),
      .tone_cfg (tone_cfg),
      .headroom (headroom),
      .fe_cfg   (fe_cfg),
      .fe_status (fe_status),
      .events    (events),
      .mon_cfg   (mon_cfg),
      .mon_events(mon_events),
      .pps_cfg   (pps_cfg),
      .pps_status(pps_status),
      .track_ctl (track_ctl),
      .track_status(track_status),
      .capture_ctl(capture_ctl),
      .capture_status(capture_status),
      .event_status(event_status),
      .crest_report(crest_report)
  );

  tbx_time #(
      .CFG  (CFG),
      .req_t(time_req_t),
      .rsp_t(time_rsp_t)
  ) u_time (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .req      (time_req),
      .rsp      (time_rsp),
      .tick     (tick),
      .gen_ctl   (gen_ctl),
      .desc_push (desc_push),
      .pps       (pps),
      .pps_cfg   (pps_cfg),
      .pps_status(pps_status),
      .flush     (time_flush)
  );

  // Excitation path
  tbx_tone #(
      .CFG    (CFG),
      .lanes_t(lanes_t),
      .refs_t (refs_t)
  ) u_tone (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .tick      (tick),
      .gen_ctl   (gen_ctl),
      .stage_wr  (stage_wr),
      .tone_cfg  (tone_cfg),
      .csum_clip (csum_out.clip),
      .synth_clip(synth_out.clip),
      .lanes     (lane_values),
      .refs      (refs)
  );

  tbx_csum #(
      .CFG  (CFG),
      .req_t(lanes_t),
      .rsp_t(csum_out_t)
  ) u_csum (
      .clk     (clk),
      .rst_n   (rst_sync_n),
      .tick    (tick),
      .headroom(headroom),
      .lanes   (lane_values),
      .out     (csum_out)
  );

  tbx_synth #(
      .CFG  (CFG),
      .req_t(csum_out_t),
      .rsp_t(synth_out_t)
  ) u_synth (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .tick (tick),
      .in   (csum_out),
      .out  (synth_out),
      .tap  (crest_tap)
  );

  assign dac_data = synth_out.dac;

  // Crest meter on the synthesis bank's output
  tbx_crest #(
      .CFG(CFG)
  ) u_crest (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .tick     (tick),
      .gen_ctl  (gen_ctl),
      .csum_clip(csum_out.clip),
      .tap      (crest_tap),
      .report   (crest_report)
  );

  // Analysis path
  tbx_adcfe #(
      .CFG  (CFG),
      .req_t(fe_cfg_t),
      .rsp_t(fe_out_t)
  ) u_adcfe (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .tick     (tick),
      .cfg      (fe_cfg),
      .adc      (adc_data),
      .adc_ovr  (adc_ovr),
      .loopback (synth_out.loopback),
      .out      (fe_out),
      .status   (fe_status),
      .ovr_event(fe_ovr_event)
  );

  tbx_anly #(
      .CFG  (CFG),
      .req_t(fe_out_t),
      .rsp_t(anly_out_t)
  ) u_anly (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .tick (tick),
      .in   (fe_out),
      .out  (anly_out)
  );

  tbx_demod #(
      .CFG   (CFG),
      .refs_t(refs_t),
      .req_t (anly_out_t),
      .rsp_t (rec_t)
  ) u_demod (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .tick           (tick),
      .refs           (refs),
      .anly           (anly_out),
      .desc_push      (desc_push),
      .flush          (time_flush),
      .drain_soon     (drain_soon),
      .drain          (drain),
      .drain_hdr      (drain_hdr),
      .frame_hdr      (frame_hdr),
      .track_in       (track_pair),
      .discard        (track_discard),
      .frame_ready    (frame_ready),
      .frame_take     (frame_take),
      .rec            (demod_rec),
      .drop_event     (drop_event),
      .abort_event    (abort_event),
      .saturated_event(saturated_event)
  );

  // Resonance tracking on the drain
  tbx_track #(
      .CFG(CFG)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .drain     (drain),
      .drain_soon(drain_soon),
      .discard   (track_discard),
      .ctl       (track_ctl),
      .pulse_in  (pulse_in),
      .pulse_bits(pulse_bits),
      .out       (track_pair),
      .status    (track_status)
  );

  // Photon-pulse capture beside the loop
  tbx_pulse #(
      .CFG(CFG)
  ) u_pulse (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .drain      (drain),
      .drain_soon (drain_soon),
      .drain_hdr  (drain_hdr),
      .pulse_in   (pulse_in),
      .ctl        (capture_ctl),
      .drain_start(drain_start),
      .pulse_bits (pulse_bits),
      .events     (event_pair),
      .status     (capture_status)
  );

  tbx_event #(
      .CFG(CFG)
  ) u_event (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .drain_start(drain_start),
      .drain_hdr  (drain_hdr),
      .cfg        (capture_ctl.cfg),
      .event_pair (event_pair),
      .event_ready(event_ready),
      .event_seq  (event_seq),
      .event_take (event_take),
      .stream     (event_stream),
      .status     (event_status)
  );

  // Output path
  tbx_qmon #(
      .CFG  (CFG),
      .req_t(rec_t),
      .rsp_t(rec_t)
  ) u_qmon (
      .clk   (clk),
      .rst_n (rst_sync_n),
      .cfg   (mon_cfg),
      .in    (demod_rec),
      .out   (qmon_rec),
      .events(mon_events)
  );

  tbx_pkt #(
      .CFG  (CFG),
      .req_t(rec_t),
      .rsp_t(axis_t)
  ) u_pkt (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .frame_ready(frame_ready),
      .frame_take (frame_take),
      .frame_hdr  (frame_hdr),
      .event_ready(event_ready),
      .event_seq  (event_seq),
      .event_take (event_take),
      .event_in   (event_stream),
      .rec        (qmon_rec),
      .axis       (axis),
      .tready     (axis_tready),
      .frame_event(frame_event)
  );

  assign axis_tdata  = axis.tdata;
  assign axis_tkeep  = axis.tkeep;
  assign axis_tlast  = axis.tlast;
  assign axis_tvalid = axis.tvalid;

`ifndef SYNTHESIS
  // Keep every beat full
  a_tkeep_full :
  assert property (@(posedge clk) disable iff (!rst_sync_n) axis_tvalid |-> (axis_tkeep == '1))
  else $error("tbx_top: partial beat");

  // Hold the outputs quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_sync_n |-> (!axis_tvalid && !pready))
  else $error("tbx_top: output active in reset");

  // Answer every APB access with known signals
  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_sync_n) (psel && penable) |-> !$isunknown(
      {pready, pslverr}
  ))
  else $error("tbx_top: unknown APB response");
`endif

endmodule
