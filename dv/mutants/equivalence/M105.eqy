[gold]
read_slang -D TBX_SMALL gold/rtl/tbx_pkg.sv gold/rtl/tbx_ram_sp.sv gold/rtl/tbx_stage.sv gold/rtl/tbx_step_arm.sv gold/rtl/tbx_sweep.sv gold/rtl/tbx_search.sv gold/rtl/tbx_settings.sv gold/rtl/tbx_counters.sv gold/rtl/tbx_mon_regs.sv gold/rtl/tbx_pps_regs.sv gold/rtl/tbx_table.sv gold/rtl/tbx_change.sv gold/rtl/tbx_main_regs.sv gold/rtl/tbx_track_regs.sv gold/rtl/tbx_capture_regs.sv gold/rtl/tbx_crest_regs.sv gold/rtl/tbx_regs.sv gold/macros/fakeram_model.sv gold/macros/fakeram_32x46.sv gold/macros/fakeram7_64x256.sv gold/macros/fakeram7_256x256.sv gold/macros/fakeram_256x128.sv gold/macros/fakeram7_2048x39.sv --top tbx_regs
prep -top tbx_regs

[gate]
read_slang -D TBX_SMALL gate/rtl/tbx_pkg.sv gate/rtl/tbx_ram_sp.sv gate/rtl/tbx_stage.sv gate/rtl/tbx_step_arm.sv gate/rtl/tbx_sweep.sv gate/rtl/tbx_search.sv gate/rtl/tbx_settings.sv gate/rtl/tbx_counters.sv gate/rtl/tbx_mon_regs.sv gate/rtl/tbx_pps_regs.sv gate/rtl/tbx_table.sv gate/rtl/tbx_change.sv gate/rtl/tbx_main_regs.sv gate/rtl/tbx_track_regs.sv gate/rtl/tbx_capture_regs.sv gate/rtl/tbx_crest_regs.sv gate/rtl/tbx_regs.sv gate/macros/fakeram_model.sv gate/macros/fakeram_32x46.sv gate/macros/fakeram7_64x256.sv gate/macros/fakeram7_256x256.sv gate/macros/fakeram_256x128.sv gate/macros/fakeram7_2048x39.sv --top tbx_regs
prep -top tbx_regs

[strategy sat]
use sat
depth 2

# The mutated read decode only changes the PPS page's read data in cycles without an access to
# the page, which the register file never passes to prdata. The page's read flag and response and
# the register file's read data are left unmatched, so that the proof of prdata sees them together
# with the completion that gates them. The page and table requests, which carry the access, the
# access and the completion are left unmatched too, so that the proof sees that a completed read
# of the page is an access to it.
[match tbx_regs]
gold-nomatch u_pps_regs.read
gate-nomatch u_pps_regs.read
gold-nomatch u_pps_regs.rsp*
gate-nomatch u_pps_regs.rsp*
gold-nomatch pps_page_rsp*
gate-nomatch pps_page_rsp*
gold-nomatch rdata
gate-nomatch rdata
gold-nomatch access
gate-nomatch access
gold-nomatch complete
gate-nomatch complete
gold-nomatch pps_page_req*
gate-nomatch pps_page_req*
gold-nomatch u_pps_regs.req*
gate-nomatch u_pps_regs.req*

# Prove the read data and the ready of the response in one partition, because the ready carries
# the completion that gates the data. Every request that carries the completion or the access
# is left unmatched too, so that no copy of them enters the partition as a free input.
gold-nomatch u_table.req*
gate-nomatch u_table.req*
gold-nomatch u_mon_regs.req*
gate-nomatch u_mon_regs.req*
gold-nomatch mon_page_req*
gate-nomatch mon_page_req*
gold-nomatch table_req*
gate-nomatch table_req*
gold-nomatch change_req*
gate-nomatch change_req*
gold-nomatch u_change.req*
gate-nomatch u_change.req*
gold-nomatch u_change.table_req*
gate-nomatch u_change.table_req*
gold-nomatch u_change.u_table.req*
gate-nomatch u_change.u_table.req*
gold-nomatch main_req*
gate-nomatch main_req*
gold-nomatch u_main.req*
gate-nomatch u_main.req*
gold-nomatch track_page_req*
gate-nomatch track_page_req*
gold-nomatch u_track_regs.req*
gate-nomatch u_track_regs.req*
gold-nomatch capture_page_req*
gate-nomatch capture_page_req*
gold-nomatch u_capture_regs.req*
gate-nomatch u_capture_regs.req*
gold-nomatch unit_select*
gate-nomatch unit_select*
gold-nomatch read_select*
gate-nomatch read_select*
gold-nomatch respond
gate-nomatch respond
gold-nomatch idle
gate-nomatch idle

# Leave the doubled remainders of the staging divider unmatched. Two of them can merge in one copy
# and not in the other, and partitioning then stops on a gold bit with two matches.
gold-nomatch u_change.u_table.u_stage.g_stage*.g_split.doubled*
gate-nomatch u_change.u_table.u_stage.g_stage*.g_split.doubled*

[collect tbx_regs]
join apb_rsp
