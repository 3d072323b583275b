`verilator_config
// Fault injection reaches the memory arrays, the triplicated copies and the counters
public_flat_rw -module "fakeram7_2048x39" -var "mem_q"
public_flat_rw -module "fakeram7_256x32" -var "mem_q"
public_flat_rw -module "dky_tmr_reg" -var "copy_a"
public_flat_rw -module "dky_tmr_reg" -var "copy_b"
public_flat_rw -module "dky_tmr_reg" -var "copy_c"
public_flat_rw -module "dky_sat_counter" -var "count_value"
