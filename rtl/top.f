rtl/dcf_pkg.sv
rtl/common/dcf_secded_pkg.sv
rtl/common/dcf_secded_enc.sv
rtl/common/dcf_secded_dec.sv
rtl/common/dcf_ram_sp.sv
rtl/common/dcf_ram_1r1w.sv
rtl/common/dcf_fifo.sv
rtl/common/dcf_ram_fifo.sv
rtl/common/dcf_rr_arb.sv
rtl/alloc/dcf_alloc_merge.sv
rtl/alloc/dcf_sb_opener.sv
rtl/alloc/dcf_slot_table.sv
rtl/alloc/dcf_stream.sv
rtl/alloc/dcf_holding.sv
rtl/alloc/dcf_write_alloc.sv
rtl/valid/dcf_free_pool.sv
rtl/valid/dcf_sb_state.sv
rtl/valid/dcf_bitmap_buffer.sv
rtl/valid/dcf_valid_tracker.sv
rtl/valid/dcf_erase_gate.sv
rtl/gc/dcf_victim_tables_pkg.sv
rtl/gc/dcf_victim_pkg.sv
rtl/gc/dcf_victim_lists.sv
rtl/gc/dcf_victim_select.sv
rtl/gc/dcf_gc_pkg.sv
rtl/gc/dcf_gc_walk.sv
rtl/gc/dcf_gc_move.sv
rtl/gc/dcf_gc_engine.sv
rtl/health/dcf_health_pkg.sv
rtl/health/dcf_health_queue.sv
rtl/health/dcf_health_counts.sv
rtl/health/dcf_health_refresh.sv
rtl/health/dcf_health_retire.sv
rtl/health/dcf_health_lost.sv
rtl/health/dcf_health.sv
rtl/port/dcf_dram_port.sv
rtl/port/dcf_die_port.sv
rtl/regs/dcf_regs_counters.sv
rtl/regs/dcf_regs_irq.sv
rtl/regs/dcf_apb_regs.sv
rtl/map/dcf_map_pkg.sv
rtl/map/dcf_map_arbiter.sv
rtl/map/dcf_map_oplist.sv
rtl/map/dcf_map_mshr.sv
rtl/map/dcf_map_writeback.sv
rtl/map/dcf_map_lookup.sv
rtl/map/dcf_map_execute.sv
rtl/map/dcf_map_commit.sv
rtl/map/dcf_map_cache.sv
rtl/frontend/dcf_frontend_pkg.sv
rtl/frontend/dcf_cmd_table.sv
rtl/frontend/dcf_cmd_conflict.sv
rtl/frontend/dcf_read_tracker.sv
rtl/frontend/dcf_cmd_frontend.sv
rtl/journal/dcf_journal_pkg.sv
rtl/journal/dcf_journal_oldest.sv
rtl/journal/dcf_journal_table.sv
rtl/journal/dcf_journal_writer.sv
rtl/journal/dcf_journal_header.sv
rtl/journal/dcf_journal_barrier.sv
rtl/journal/dcf_journal_noslot.sv
rtl/journal/dcf_journal_again.sv
rtl/journal/dcf_journal.sv
rtl/journal/dcf_checkpoint_die.sv
rtl/journal/dcf_checkpoint_dram.sv
rtl/journal/dcf_checkpoint.sv
rtl/mount/dcf_mount_pkg.sv
rtl/mount/dcf_format.sv
rtl/mount/dcf_mount_root.sv
rtl/mount/dcf_mount_load.sv
rtl/mount/dcf_mount_clear.sv
rtl/mount/dcf_mount_scan.sv
rtl/mount/dcf_mount_replay.sv
rtl/mount/dcf_mount_rebuild.sv
rtl/mount/dcf_mount_resume.sv
rtl/mount/dcf_mount.sv
rtl/dcf_top.sv
