# The parity stages differ between the copies only in their reset value, and a transform result
# reads a stage only after an edge that loaded it. Leave the stages, the valid pipe and the
# rotation unmatched, so that each output register's partition holds the whole path, and let
# the deeper induction cover the transform latency for the partitions that need it.

[gold]
read_slang -D TBX_SMALL gold/rtl/tbx_pkg.sv gold/rtl/tbx_proto_pkg.sv gold/rtl/tbx_fft16.sv gold/rtl/tbx_split_tree.sv gold/rtl/tbx_anly.sv --top tbx_anly
prep -top tbx_anly

[gate]
read_slang -D TBX_SMALL gate/rtl/tbx_pkg.sv gate/rtl/tbx_proto_pkg.sv gate/rtl/tbx_fft16.sv gate/rtl/tbx_split_tree.sv gate/rtl/tbx_anly.sv --top tbx_anly
prep -top tbx_anly

[match tbx_anly]
gold-nomatch side_odd_q
gate-nomatch side_odd_q
gold-nomatch fft_in_valid_q
gate-nomatch fft_in_valid_q
gold-nomatch fft_out_valid
gate-nomatch fft_out_valid
gold-nomatch /u_fft\.(in_valid|out_valid|valid_pipe)/
gate-nomatch /u_fft\.(in_valid|out_valid|valid_pipe)/
gold-nomatch /g_out\[\d+\]\.(negate|turned_re|turned_im|rounded_re|rounded_im)/
gate-nomatch /g_out\[\d+\]\.(negate|turned_re|turned_im|rounded_re|rounded_im)/

[strategy sat]
use sat
depth 2

[strategy deep]
use sat
depth 11
