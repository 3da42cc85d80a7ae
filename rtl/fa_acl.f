// Futtsu-ACL design files
+incdir+.
fa_pkg.sv

// Wrappers
fa_rst_sync.sv
fa_ram_sp.sv
fa_ram_1r1w.sv

// SECDED codes
fa_secded_enc.sv
fa_secded_dec.sv

// Lookup front
fa_slot_arbiter.sv
fa_key_builder.sv
fa_range_check.sv
fa_udf_extract.sv
fa_partition_index.sv
fa_rule_bank.sv
fa_slot_compare.sv
fa_lookup_front.sv

// Lookup back
fa_tcam.sv
fa_merge.sv
fa_action_table.sv
fa_result_fifo.sv
fa_counter.sv
fa_policer_refill.sv
fa_policer_loop.sv
fa_policer.sv
fa_lookup_back.sv

// Host interface
fa_apb_regs.sv
fa_cmd_queue.sv
fa_cpl_queue.sv
fa_scrubber.sv
fa_host_if.sv

// Update engine
fa_init_walker.sv
fa_table_cmd.sv
fa_meter_cmd.sv
fa_cmd_exec.sv
fa_tcam_space.sv
fa_rule_dir.sv
fa_range_planner.sv
fa_rule_image.sv
fa_copy_gen.sv
fa_bucket_summary.sv
fa_place_search.sv
fa_place_move.sv
fa_slot_placer.sv
fa_copy_walk.sv
fa_insert_seq.sv
fa_rule_seq.sv
fa_fix_queue.sv
fa_fix_seq.sv
fa_op_port.sv
fa_update_engine.sv

// Top level
fa_acl_top.sv
