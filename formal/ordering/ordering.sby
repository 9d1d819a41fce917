[tasks]
order
atomic
spacing
cover

[options]
order: mode bmc
order: depth 32
atomic: mode bmc
atomic: depth 25
spacing: mode prove
cover: mode cover
cover: depth 28
cover: vcd off

[engines]
order: abc bmc3
atomic: abc bmc3
spacing: abc pdr
cover: smtbmc bitwuzla

[script]
order: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -I. ila_pkg.sv ila_delay.sv ila_fifo.sv ila_sram_sp.sv ila_range_encoder.sv ila_key_builder.sv ila_search_arbiter.sv ila_tcam_macro.sv ila_tcam_bank.sv ila_match_resolver.sv ila_action_fetch.sv ila_result_queue.sv ordering_formal.sv -G DataBits=2 -G CheckAtomic=0 -G CheckSpacing=0 --top ordering_formal
atomic: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -I. ila_pkg.sv ila_delay.sv ila_fifo.sv ila_sram_sp.sv ila_range_encoder.sv ila_key_builder.sv ila_search_arbiter.sv ila_tcam_macro.sv ila_tcam_bank.sv ila_match_resolver.sv ila_action_fetch.sv ila_result_queue.sv ordering_formal.sv -G DataBits=2 -G CheckOrder=0 -G CheckSpacing=0 --top ordering_formal
spacing: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -I. ila_pkg.sv ila_delay.sv ila_fifo.sv ila_sram_sp.sv ila_range_encoder.sv ila_key_builder.sv ila_search_arbiter.sv ila_tcam_macro.sv ila_tcam_bank.sv ila_match_resolver.sv ila_action_fetch.sv ila_result_queue.sv ordering_formal.sv -G DataBits=2 -G CheckOrder=0 -G CheckAtomic=0 --top ordering_formal
cover: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -I. ila_pkg.sv ila_delay.sv ila_fifo.sv ila_sram_sp.sv ila_range_encoder.sv ila_key_builder.sv ila_search_arbiter.sv ila_tcam_macro.sv ila_tcam_bank.sv ila_match_resolver.sv ila_action_fetch.sv ila_result_queue.sv ordering_formal.sv -G DataBits=2 --top ordering_formal
prep -flatten -top ordering_formal
async2sync
dffunmap

[files]
rtl/ila_pkg.sv
rtl/ila_assert.svh
rtl/ila_delay.sv
rtl/ila_fifo.sv
rtl/ila_sram_sp.sv
rtl/ila_range_encoder.sv
rtl/ila_key_builder.sv
rtl/ila_search_arbiter.sv
formal/ordering/ila_tcam_macro.sv
rtl/ila_tcam_bank.sv
rtl/ila_match_resolver.sv
rtl/ila_action_fetch.sv
rtl/ila_result_queue.sv
formal/ordering/ordering_formal.sv
