-f rtl/dky_rtl.f

// MACRO MODELS
rtl/wrappers/macros/fakeram7_256x32.sv
rtl/wrappers/macros/fakeram7_2048x39.sv

// CHECKERS
// A new checker in rtl/checkers/ is added to this list
rtl/checkers/dky_clock_gate_checker.sv
rtl/checkers/dky_crc32_step_checker.sv
rtl/checkers/dky_fifo_checker.sv
rtl/checkers/dky_reset_sync_checker.sv
rtl/checkers/dky_secded_dec_checker.sv
rtl/checkers/dky_secded_enc_checker.sv
rtl/checkers/dky_sram_sp_checker.sv
rtl/checkers/dky_tmr_reg_checker.sv
rtl/checkers/dky_neighbor_keep_checker.sv
rtl/checkers/dky_self_test_checker.sv
rtl/checkers/dky_latency_buffer_checker.sv
rtl/checkers/dky_event_builder_checker.sv
rtl/checkers/dky_phase_lock_checker.sv
rtl/checkers/dky_trigger_timing_checker.sv
rtl/checkers/dky_trigger_primitive_checker.sv
rtl/checkers/dky_apb_regs_checker.sv
rtl/checkers/dky_cfg_regs_checker.sv
rtl/checkers/dky_cfg_global_checker.sv
rtl/checkers/dky_cfg_selftest_checker.sv
rtl/checkers/dky_cfg_optimal_filter_checker.sv
rtl/checkers/dky_monitor_checker.sv
rtl/checkers/dky_input_capture_checker.sv
rtl/checkers/dky_lane_checker.sv
rtl/checkers/dky_lane_history_checker.sv
rtl/checkers/dky_channel_bank_checker.sv
rtl/checkers/dky_pz_filter_checker.sv
rtl/checkers/dky_pedestal_tracker_checker.sv
rtl/checkers/dky_hit_finder_checker.sv
rtl/checkers/dky_derandomizer_checker.sv
rtl/checkers/dky_link_framer_checker.sv
rtl/checkers/dky_link_walker_checker.sv
rtl/checkers/dky_link_packer_checker.sv
