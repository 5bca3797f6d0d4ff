# The tone estimator has no parameters and no build-dependent width, so it is read on its own.
# The three move sums are left unmatched, so that the partition of the picked move holds the
# sums with the jump and the limit that they are formed from.

[gold]
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_track_tone.sv --top tbx_track_tone
prep -top tbx_track_tone

[gate]
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_track_tone.sv --top tbx_track_tone
prep -top tbx_track_tone

[match tbx_track_tone]
gold-nomatch /move_(up|down|jump)_15/
gate-nomatch /move_(up|down|jump)_15/

[strategy sat]
use sat
depth 2
