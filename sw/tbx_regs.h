/* Readout engine register map */

#ifndef TBX_REGS_H
#define TBX_REGS_H

#include <stdint.h>

/* Register offsets from the block's APB base, 32-bit word access only */
#define TBX_ID 0x000u
#define TBX_CONFIG 0x004u
#define TBX_CONTROL 0x008u
#define TBX_STATUS 0x00Cu
#define TBX_ERROR 0x010u
#define TBX_N_NEXT 0x014u
#define TBX_N_ACTIVE 0x018u
#define TBX_N_PENDING 0x01Cu
#define TBX_COMMIT 0x020u
#define TBX_EPOCH 0x024u
#define TBX_DELAY 0x028u
#define TBX_HEADROOM 0x02Cu
#define TBX_FE_CONTROL 0x030u
#define TBX_IQ_GAIN 0x034u
#define TBX_IQ_PHASE 0x038u
#define TBX_DC_RE 0x03Cu
#define TBX_DC_IM 0x040u
#define TBX_COUNT_LO 0x044u
#define TBX_COUNT_HI 0x048u
#define TBX_CSUM_CLIPS 0x080u
#define TBX_SYNTH_CLIPS 0x084u
#define TBX_OVERRANGES 0x088u
#define TBX_DROPS 0x08Cu
#define TBX_ABORTS 0x090u
#define TBX_FRAMES 0x094u
#define TBX_SATURATIONS 0x098u
#define TBX_SWEEP_STEP 0x0C0u
#define TBX_SWEEP_K 0x0C4u
#define TBX_SWEEP_COUNT 0x0C8u
#define TBX_SWEEP_END 0x0CCu
#define TBX_SWEEP_CONTROL 0x0D0u
#define TBX_SWEEP_STATUS 0x0D4u
#define TBX_MON_CONTROL 0x100u
#define TBX_MON_SETTINGS 0x104u
#define TBX_GLITCHES 0x108u
#define TBX_PPS_CONTROL 0x180u
#define TBX_PPS_CONFIG 0x184u
#define TBX_PPS_WIDTH 0x188u
#define TBX_PPS_PERIOD 0x18Cu
#define TBX_PPS_TOLERANCE 0x190u
#define TBX_PPS_LOAD_LO 0x194u
#define TBX_PPS_LOAD_HI 0x198u
#define TBX_PPS_STATUS 0x19Cu
#define TBX_PPS_CAPTURE_LO 0x1A0u
#define TBX_PPS_CAPTURE_HI 0x1A4u
#define TBX_PPS_PULSES 0x1A8u
#define TBX_PPS_RUNTS 0x1ACu
#define TBX_PPS_OUTSIDE 0x1B0u
#define TBX_PPS_MISSES 0x1B4u
#define TBX_PPS_REACQUIRES 0x1B8u
#define TBX_TRACK_MODE 0x200u
#define TBX_TRACK_STATUS 0x204u
#define TBX_TRACK_SCALE 0x208u
#define TBX_TRACK_GAIN 0x20Cu
#define TBX_TRACK_BOUND 0x210u
#define TBX_TRACK_OUTLIER 0x214u
#define TBX_TRACK_STEP 0x218u
#define TBX_TRACK_LANDINGS 0x220u
#define TBX_TRACK_OUTLIERS 0x224u
#define TBX_TRACK_REACQUIRES 0x228u
#define TBX_TRACK_BOUND_HITS 0x22Cu
#define TBX_CAPTURE_MODE 0x280u
#define TBX_CAPTURE_STATUS 0x284u
#define TBX_CAPTURE_CONTROL 0x288u
#define TBX_CAPTURE_TIMING 0x28Cu
#define TBX_CAPTURE_COINCIDENCE 0x290u
#define TBX_CAPTURE_TRIGGERS 0x2A0u
#define TBX_CAPTURE_EVENTS 0x2A4u
#define TBX_CAPTURE_LOST 0x2A8u
#define TBX_CAPTURE_VETOED 0x2ACu
#define TBX_CAPTURE_ABORTED 0x2B0u
#define TBX_CAPTURE_TRUNCATED 0x2B4u
#define TBX_CAPTURE_COINCIDENT 0x2B8u
#define TBX_CAPTURE_DROPS 0x2BCu
#define TBX_EXCITATION 0x300u
#define TBX_EXCITATION_STATUS 0x304u
#define TBX_PLAN_NEXT 0x308u
#define TBX_PLAN_NEXT_SEED 0x30Cu
#define TBX_PLAN_ACTIVE 0x310u
#define TBX_PLAN_ACTIVE_SEED 0x314u
#define TBX_CREST_TIME 0x320u
#define TBX_CREST_PEAK 0x324u
#define TBX_CREST_POWER_LO 0x328u
#define TBX_CREST_POWER_HI 0x32Cu
#define TBX_CREST_DAC_SATS 0x330u
#define TBX_CREST_CSUM_SATS 0x334u
#define TBX_CREST_WINDOWS 0x338u
#define TBX_CREST_MAX_PEAK 0x33Cu
#define TBX_CREST_LIMIT 0x340u
#define TBX_CREST_OVERS 0x344u
#define TBX_CREST_STATUS 0x348u
#define TBX_SEARCH_COUNT 0x360u
#define TBX_SEARCH_BASE 0x364u
#define TBX_SEARCH_CONTROL 0x368u
#define TBX_SEARCH_STATUS 0x36Cu
#define TBX_SEARCH_BEST_SEED 0x370u
#define TBX_SEARCH_BEST_PEAK 0x374u
#define TBX_SEARCH_BEST_SATS 0x378u
#define TBX_CAPTURE_TONE 0x4000u
#define TBX_TABLE 0x8000u
#define TBX_TRACK_TONE 0xC000u

/* ID */
#define TBX_ID_VALUE 0x54424D58u

/* CONFIG */
#define TBX_CONFIG_TONES_SHIFT 0
#define TBX_CONFIG_TONES_MASK 0x0000FFFFu
#define TBX_CONFIG_CHANNELS_SHIFT 16
#define TBX_CONFIG_CHANNELS_MASK 0x00FF0000u
#define TBX_CONFIG_TAPS_SHIFT 24
#define TBX_CONFIG_TAPS_MASK 0xFF000000u

/* CONTROL, write only, reads as zero */
#define TBX_CONTROL_START 0x1u
#define TBX_CONTROL_STOP 0x2u

/* STATUS */
#define TBX_STATUS_STATE_SHIFT 0
#define TBX_STATUS_STATE_MASK 0x003u
#define TBX_STATUS_START_ALLOWED 0x004u
#define TBX_STATUS_CHANGE_PENDING 0x008u
#define TBX_STATUS_STAGING_BUSY 0x010u
#define TBX_STATUS_CLEAR_BUSY 0x020u
#define TBX_STATUS_ACTIVE_BANK 0x040u
#define TBX_STATUS_PENDING_SWAP 0x080u
#define TBX_STATUS_PENDING_NEW_N 0x100u
#define TBX_STATUS_SETTINGS_PENDING 0x200u
#define TBX_STATUS_SWEEP_RUNNING 0x400u
#define TBX_STATUS_RESET 0x00000024u

/* STATUS state field */
#define TBX_STATE_IDLE 0u
#define TBX_STATE_RUNNING 1u
#define TBX_STATE_STOPPING 2u

/* ERROR, sticky, write one to clear */
#define TBX_ERROR_N_ILLEGAL 0x01u
#define TBX_ERROR_COMMIT_REJECTED 0x02u
#define TBX_ERROR_START_REJECTED 0x04u
#define TBX_ERROR_TABLE_REJECTED 0x08u
#define TBX_ERROR_DELAY_REJECTED 0x10u
#define TBX_ERROR_VALUE_REJECTED 0x20u
#define TBX_ERROR_ADDRESS 0x40u
#define TBX_ERROR_SWEEP_REJECTED 0x80u
#define TBX_ERROR_ALL 0xFFu

/* Window length, N_NEXT must be even and within these limits */
#define TBX_N_MASK 0x0000FFFFu
#define TBX_N_MIN 1024u
#define TBX_N_MAX 65534u
#define TBX_N_RESET 65520u

/* COMMIT, write only, reads as zero */
#define TBX_COMMIT_SWAP 0x1u
#define TBX_COMMIT_NEW_N 0x2u
#define TBX_COMMIT_PLAN 0x4u

/* DELAY, in channel samples, written only while idle */
#define TBX_DELAY_MASK 0x000000FFu
#define TBX_DELAY_MIN 28u
#define TBX_DELAY_MAX 255u
#define TBX_DELAY_RESET 44u

/* HEADROOM */
#define TBX_HEADROOM_MASK 0x7u
#define TBX_HEADROOM_RESET 4u

/* FE_CONTROL */
#define TBX_FE_INPUT_SHIFT 0
#define TBX_FE_INPUT_MASK 0x0003u
#define TBX_FE_DC_ENABLE 0x0010u
#define TBX_FE_DC_FREEZE 0x0020u
#define TBX_FE_DC_SHIFT_SHIFT 8
#define TBX_FE_DC_SHIFT_MASK 0x0F00u
#define TBX_FE_IQ_ENABLE 0x1000u

/* FE_CONTROL input select */
#define TBX_INPUT_ADC 0u
#define TBX_INPUT_LOOPBACK 1u
#define TBX_INPUT_SUM 2u

/* IQ_GAIN and IQ_PHASE, 16-bit signed in bits [15:0] */
#define TBX_IQ_MASK 0x0000FFFFu
#define TBX_IQ_GAIN_UNITY 16384

/* Sweep, K and COUNT from 1 to 65,535, STEP 16-bit signed in bits [15:0] */
#define TBX_SWEEP_STEP_MASK 0x0000FFFFu
#define TBX_SWEEP_K_MASK 0x0000FFFFu
#define TBX_SWEEP_COUNT_MASK 0x0000FFFFu
#define TBX_SWEEP_END_RETURN 0x1u
#define TBX_SWEEP_GO 0x1u
#define TBX_SWEEP_STOP 0x2u
#define TBX_SWEEP_STATUS_INDEX_SHIFT 0
#define TBX_SWEEP_STATUS_INDEX_MASK 0x0000FFFFu
#define TBX_SWEEP_STATUS_RUNNING 0x00010000u
#define TBX_SWEEP_STATUS_LATE 0x00020000u

/* MON_CONTROL */
#define TBX_MON_ENABLE 0x1u
#define TBX_MON_SUBSTITUTE 0x2u

/* MON_SETTINGS, k and W must not be zero */
#define TBX_MON_K_SHIFT 0
#define TBX_MON_K_MASK 0x0000000Fu
#define TBX_MON_MEAN_SHIFT_SHIFT 4
#define TBX_MON_MEAN_SHIFT_MASK 0x000000F0u
#define TBX_MON_VAR_SHIFT_SHIFT 8
#define TBX_MON_VAR_SHIFT_MASK 0x00000F00u
#define TBX_MON_WARMUP_SHIFT 16
#define TBX_MON_WARMUP_MASK 0x00FF0000u
#define TBX_MON_RESTART_SHIFT 24
#define TBX_MON_RESTART_MASK 0xFF000000u
#define TBX_MON_SETTINGS_RESET 0x08400445u

/* PPS_CONTROL, write only, reads as zero */
#define TBX_PPS_ARM 0x1u
#define TBX_PPS_DISARM 0x2u

/* PPS_CONFIG */
#define TBX_PPS_ENABLE 0x1u
#define TBX_PPS_MISS_LIMIT_SHIFT 8
#define TBX_PPS_MISS_LIMIT_MASK 0x0000FF00u
#define TBX_PPS_CONFIG_RESET 0x00000300u

/* PPS_WIDTH in cycles, PPS_PERIOD and PPS_TOLERANCE in counter units */
#define TBX_PPS_WIDTH_MASK 0x0000FFFFu
#define TBX_PPS_WIDTH_RESET 16u
#define TBX_PPS_PERIOD_RESET 1800000000u
#define TBX_PPS_TOLERANCE_MASK 0x0000FFFFu
#define TBX_PPS_TOLERANCE_RESET 1800u

/* PPS_LOAD, a multiple of 16 */
#define TBX_PPS_LOAD_ALIGN 16u

/* PPS_STATUS */
#define TBX_PPS_STATUS_LOCKED 0x1u
#define TBX_PPS_STATUS_ARMED 0x2u

/* Channel samples from the load to the first window of a PPS start */
#define TBX_PPS_START_LEAD 64u

/* TRACK_MODE, reads the mode written last */
#define TBX_TRACK_MODE_MASK 0x3u
#define TBX_TRACK_OFF 0u
#define TBX_TRACK_RUN 1u
#define TBX_TRACK_HOLD 2u

/* TRACK_STATUS */
#define TBX_TRACK_STATUS_ON 0x1u
#define TBX_TRACK_STATUS_IN_FLIGHT 0x2u
#define TBX_TRACK_STATUS_RETURN_PENDING 0x4u
#define TBX_TRACK_STATUS_PASS 0x8u

/* Loop settings */
#define TBX_TRACK_SCALE_MASK 0x0000001Fu
#define TBX_TRACK_SCALE_RESET 0u
#define TBX_TRACK_GAIN_MASK 0x0000000Fu
#define TBX_TRACK_GAIN_RESET 2u
#define TBX_TRACK_BOUND_MASK 0x000003FFu
#define TBX_TRACK_BOUND_RESET 8u

/* TRACK_OUTLIER, limit in 1/256 bin, run count 0 never re-acquires */
#define TBX_TRACK_LIMIT_SHIFT 0
#define TBX_TRACK_LIMIT_MASK 0x0000FFFFu
#define TBX_TRACK_RUNS_SHIFT 16
#define TBX_TRACK_RUNS_MASK 0x00FF0000u
#define TBX_TRACK_OUTLIER_RESET 0x00080400u

/* TRACK_STEP, maximum step in bins (1 to 255) and hysteresis in 1/256 bin */
#define TBX_TRACK_MAX_STEP_SHIFT 0
#define TBX_TRACK_MAX_STEP_MASK 0x000000FFu
#define TBX_TRACK_HYSTERESIS_SHIFT 8
#define TBX_TRACK_HYSTERESIS_MASK 0x0000FF00u
#define TBX_TRACK_STEP_RESET 0x00002001u

/* CAPTURE_MODE and CAPTURE_STATUS, OFF only with WINDOWS; the mode reads the value written last */
#define TBX_CAPTURE_ON 0x01u
#define TBX_CAPTURE_OUTPUT_SHIFT 4
#define TBX_CAPTURE_OUTPUT_MASK 0x30u
#define TBX_CAPTURE_OUTPUT_WINDOWS 0u
#define TBX_CAPTURE_OUTPUT_BOTH 1u
#define TBX_CAPTURE_OUTPUT_EVENTS 2u

/* CAPTURE_CONTROL, baseline gain shift 0 to 12 */
#define TBX_CAPTURE_NEGATIVE 0x0001u
#define TBX_CAPTURE_VETO 0x0002u
#define TBX_CAPTURE_GAIN_SHIFT 8
#define TBX_CAPTURE_GAIN_MASK 0x0F00u
#define TBX_CAPTURE_GAIN_MAX 12u
#define TBX_CAPTURE_END_SHIFT 12
#define TBX_CAPTURE_END_MASK 0xF000u
#define TBX_CAPTURE_CONTROL_RESET 0x00001401u

/* CAPTURE_TIMING in records, maximum length 2 to 255, warm-up 0 counts as 1 */
#define TBX_CAPTURE_HOLDOFF_SHIFT 0
#define TBX_CAPTURE_HOLDOFF_MASK 0x000000FFu
#define TBX_CAPTURE_LENGTH_SHIFT 8
#define TBX_CAPTURE_LENGTH_MASK 0x0000FF00u
#define TBX_CAPTURE_LENGTH_MIN 2u
#define TBX_CAPTURE_WARMUP_SHIFT 16
#define TBX_CAPTURE_WARMUP_MASK 0x00FF0000u
#define TBX_CAPTURE_TIMING_RESET 0x00104004u

/* CAPTURE_COINCIDENCE */
#define TBX_CAPTURE_COINCIDENCE_MASK 0x00000FFFu
#define TBX_CAPTURE_COINCIDENCE_RESET 16u

/* EXCITATION reads the mode written last, EXCITATION_STATUS the mode in force */
#define TBX_EXCITATION_MODE 0x1u
#define TBX_EXCITATION_SINE 0u
#define TBX_EXCITATION_SQUARE 1u
#define TBX_EXCITATION_HELD 0x2u

/* PLAN_NEXT and PLAN_ACTIVE, seeds must not be zero */
#define TBX_PLAN_ENABLE 0x1u
#define TBX_PLAN_SEED_RESET 1u

/* Crest meter results, peak and saturation counts in bits [19:0], power in 50 bits */
#define TBX_CREST_PEAK_MASK 0x000FFFFFu
#define TBX_CREST_POWER_HI_MASK 0x0003FFFFu
#define TBX_CREST_SATS_MASK 0x000FFFFFu
#define TBX_CREST_LIMIT_MASK 0x000FFFFFu
#define TBX_CREST_LIMIT_RESET 32767u
#define TBX_CREST_STATUS_OVER 0x1u

/* Search, M from 1 to 16, seeds b to b + M - 1 all above zero and below 2^32 */
#define TBX_SEARCH_COUNT_MASK 0x0000001Fu
#define TBX_SEARCH_COUNT_MIN 1u
#define TBX_SEARCH_COUNT_MAX 16u
#define TBX_SEARCH_BASE_RESET 1u
#define TBX_SEARCH_GO 0x1u
#define TBX_SEARCH_STOP 0x2u
#define TBX_SEARCH_STATUS_RUNNING 0x1u
#define TBX_SEARCH_STATUS_DONE 0x2u
#define TBX_SEARCH_STATUS_ENDED 0x4u
#define TBX_SEARCH_MEASURED_SHIFT 8
#define TBX_SEARCH_MEASURED_MASK 0x00001F00u
#define TBX_SEARCH_BEST_SHIFT 16
#define TBX_SEARCH_BEST_MASK 0x000F0000u
#define TBX_SEARCH_BEST_SATS_MASK 0x001FFFFFu

/* Tone table */
#define TBX_TABLE_BANK_STRIDE 0x2000u
#define TBX_TABLE_ENTRY_STRIDE 8u
#define TBX_TABLE_WORD0 0u
#define TBX_TABLE_WORD1 4u
#define TBX_TABLE_ENTRY(bank, tone) \
  (TBX_TABLE + (uint32_t)(bank) * TBX_TABLE_BANK_STRIDE + (uint32_t)(tone) * TBX_TABLE_ENTRY_STRIDE)

/* Table word 0 */
#define TBX_WORD0_FREQ_SHIFT 0
#define TBX_WORD0_FREQ_MASK 0x0000FFFFu
#define TBX_WORD0_OFFSET_SHIFT 16
#define TBX_WORD0_OFFSET_MASK 0xFFFF0000u

/* Table word 1 */
#define TBX_WORD1_AMP_SHIFT 0
#define TBX_WORD1_AMP_MASK 0x07u
#define TBX_WORD1_ENABLE 0x10u

/* Per-tone tracking region, four words a tone; an access waits for the loop */
#define TBX_TRACK_TONE_STRIDE 16u
#define TBX_TRACK_ETA 0u
#define TBX_TRACK_ENABLE 4u
#define TBX_TRACK_OFFSET 8u
#define TBX_TRACK_ESTIMATE 12u
#define TBX_TRACK_TONE_ADDR(tone, word) \
  (TBX_TRACK_TONE + (uint32_t)(tone) * TBX_TRACK_TONE_STRIDE + (uint32_t)(word))

/* TRACK_ETA, 16-bit signed parts */
#define TBX_TRACK_ETA_RE_SHIFT 0
#define TBX_TRACK_ETA_RE_MASK 0x0000FFFFu
#define TBX_TRACK_ETA_IM_SHIFT 16
#define TBX_TRACK_ETA_IM_MASK 0xFFFF0000u

/* TRACK_ENABLE */
#define TBX_TRACK_ENABLE_LOOP 0x1u

/* TRACK_OFFSET, read only, applied and decided offsets sign-extended to 16 bits */
#define TBX_TRACK_APPLIED_SHIFT 0
#define TBX_TRACK_APPLIED_MASK 0x0000FFFFu
#define TBX_TRACK_DECIDED_SHIFT 16
#define TBX_TRACK_DECIDED_MASK 0xFFFF0000u

/* Per-tone capture region, four words a tone; an access waits for the capture unit */
#define TBX_CAPTURE_TONE_STRIDE 16u
#define TBX_CAPTURE_THRESHOLD 0u
#define TBX_CAPTURE_ENABLE 4u
#define TBX_CAPTURE_BASELINE 8u
#define TBX_CAPTURE_STATE 12u
#define TBX_CAPTURE_TONE_ADDR(tone, word) \
  (TBX_CAPTURE_TONE + (uint32_t)(tone) * TBX_CAPTURE_TONE_STRIDE + (uint32_t)(word))

/* CAPTURE_THRESHOLD in 1/256 bin */
#define TBX_CAPTURE_THRESHOLD_MASK 0x0000FFFFu

/* CAPTURE_ENABLE */
#define TBX_CAPTURE_ENABLE_TONE 0x1u

/* CAPTURE_BASELINE, read only, 32-bit signed in 2^-20 bin */
#define TBX_CAPTURE_BASELINE_FRACTION_BITS 20

/* CAPTURE_STATE, read only */
#define TBX_CAPTURE_PHASE_SHIFT 0
#define TBX_CAPTURE_PHASE_MASK 0x00000003u
#define TBX_CAPTURE_COUNT_SHIFT 8
#define TBX_CAPTURE_COUNT_MASK 0x0000FF00u
#define TBX_CAPTURE_PHASE_WARMUP 0u
#define TBX_CAPTURE_PHASE_IDLE 1u
#define TBX_CAPTURE_PHASE_ACTIVE 2u
#define TBX_CAPTURE_PHASE_HOLDOFF 3u

/* Pack a table entry */
static inline uint32_t tbx_word0(uint16_t freq, uint16_t offset)
{
  return ((uint32_t)offset << TBX_WORD0_OFFSET_SHIFT) | ((uint32_t)freq << TBX_WORD0_FREQ_SHIFT);
}

static inline uint32_t tbx_word1(unsigned amp, int enable)
{
  return ((amp << TBX_WORD1_AMP_SHIFT) & TBX_WORD1_AMP_MASK) | (enable ? TBX_WORD1_ENABLE : 0u);
}

/* Pack a tone's calibration */
static inline uint32_t tbx_track_eta(int16_t re, int16_t im)
{
  return ((uint32_t)(uint16_t)im << TBX_TRACK_ETA_IM_SHIFT) | (uint32_t)(uint16_t)re;
}

/* Join the two halves of a window's power */
static inline uint64_t tbx_crest_power(uint32_t low, uint32_t high)
{
  return ((uint64_t)(high & TBX_CREST_POWER_HI_MASK) << 32) | low;
}

/* Pack a capture setting */
static inline uint32_t tbx_capture_mode(int on, unsigned output)
{
  return (on ? TBX_CAPTURE_ON : 0u)
         | ((output << TBX_CAPTURE_OUTPUT_SHIFT) & TBX_CAPTURE_OUTPUT_MASK);
}

#endif /* TBX_REGS_H */
