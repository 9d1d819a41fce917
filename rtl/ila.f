+incdir+rtl
rtl/ila_pkg.sv
rtl/ila_rule_expander_pkg.sv
rtl/ila_update_engine_pkg.sv
rtl/ila_reset_sync.sv
rtl/ila_delay.sv
rtl/ila_fifo.sv
rtl/ila_sram_sp.sv
rtl/ila_range_encoder.sv
rtl/ila_key_builder.sv
rtl/ila_search_arbiter.sv
rtl/ila_tcam_bank.sv
rtl/ila_commit_convert.sv
rtl/ila_write_slots.sv
rtl/ila_match_resolver.sv
rtl/ila_action_fetch.sv
rtl/ila_result_queue.sv
rtl/ila_cmd_if.sv
rtl/ila_reg_block.sv
rtl/ila_rule_expander_gen.sv
rtl/ila_rule_expander_buffer.sv
rtl/ila_rule_expander_emit.sv
rtl/ila_rule_expander.sv
rtl/ila_update_engine_map.sv
rtl/ila_update_engine_links.sv
rtl/ila_update_engine_plan.sv
rtl/ila_update_engine_move.sv
rtl/ila_update_engine_space.sv
rtl/ila_update_engine_mirror.sv
rtl/ila_update_engine_order.sv
rtl/ila_update_engine_plan_stage.sv
rtl/ila_update_engine_write_stage.sv
rtl/ila_update_engine.sv
rtl/ila_top.sv
