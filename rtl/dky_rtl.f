// PACKAGES
rtl/dky_pkg.sv
rtl/wrappers/dky_secded_pkg.sv

// WRAPPERS
rtl/wrappers/dky_sram_sp.sv
rtl/wrappers/dky_clock_gate.sv
rtl/wrappers/dky_reset_sync.sv
rtl/wrappers/dky_tmr_reg.sv
rtl/wrappers/dky_secded_enc.sv
rtl/wrappers/dky_secded_dec.sv
rtl/wrappers/dky_secded72_enc.sv
rtl/wrappers/dky_secded72_dec.sv
rtl/wrappers/dky_secded20_enc.sv
rtl/wrappers/dky_secded20_dec.sv
rtl/wrappers/dky_crc32_step.sv
rtl/wrappers/dky_fifo.sv

// UNITS
rtl/dky_phase_lock.sv
rtl/dky_input_capture.sv
rtl/dky_pz_filter.sv
rtl/dky_pedestal_tracker.sv
rtl/dky_hit_finder.sv
rtl/dky_lane_history.sv
rtl/dky_lane.sv
rtl/dky_tmr_copy_gates.sv
rtl/dky_channel_bank.sv
rtl/dky_neighbor_keep.sv
rtl/dky_self_test.sv
rtl/dky_latency_buffer.sv
rtl/dky_trigger_timing.sv
rtl/dky_trigger_primitive.sv
rtl/dky_event_builder_lane.sv
rtl/dky_event_builder.sv
rtl/dky_derandomizer.sv
rtl/dky_link_packer.sv
rtl/dky_link_walker.sv
rtl/dky_link_framer.sv
rtl/dky_optimal_filter.sv
rtl/dky_apb_regs.sv
rtl/dky_commit_ctrl.sv
rtl/dky_sat_counter.sv
rtl/dky_monitor.sv
rtl/dky_cfg_staged.sv
rtl/dky_cfg_global.sv
rtl/dky_cfg_selftest.sv
rtl/dky_cfg_optimal_filter.sv
rtl/dky_cfg_regs.sv
rtl/dky_top.sv
