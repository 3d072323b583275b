# CLOCK
set clk_period 2272
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# DATA INPUTS
set data_inputs [list adc_strobe fcmd_bcr fcmd_ecr fcmd_resync fcmd_cal fcmd_l1a \
  apb_psel apb_penable apb_pwrite link_ready]
set_input_delay -clock clk -max [expr {$clk_period * 0.4}] [get_ports $data_inputs]
set_input_delay -clock clk -min 0 [get_ports $data_inputs]
# ADC words are held for a whole crossing, but they are timed as single-cycle paths and take
# no multicycle exception
set_input_delay -clock clk -max [expr {$clk_period * 0.4}] \
  [get_ports {adc_sample* apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*}]
set_input_delay -clock clk -min 0 \
  [get_ports {adc_sample* apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*}]

# EDGE BITS
# Launched at the start of a period and sampled at its phase 5, so a board path of up to one
# cycle is allowed in each direction
set_input_delay -clock clk -max [expr {$clk_period * 0.6}] [get_ports {edge_left_in* edge_right_in*}]
set_input_delay -clock clk -min 0 [get_ports {edge_left_in* edge_right_in*}]
set_output_delay -clock clk -max [expr {$clk_period * 0.4}] [get_ports {edge_left_out* edge_right_out*}]
set_output_delay -clock clk -min 0 [get_ports {edge_left_out* edge_right_out*}]

# OUTPUTS
set_output_delay -clock clk -max [expr {$clk_period * 0.4}] \
  [get_ports {apb_prdata* apb_pready apb_pslverr link_data* link_valid link_last \
  tp_data* tp_valid tp_first cal_inject alarm}]
set_output_delay -clock clk -min 0 \
  [get_ports {apb_prdata* apb_pready apb_pslverr link_data* link_valid link_last \
  tp_data* tp_valid tp_first cal_inject alarm}]

# RESET AND TEST
# The reset is released through the synchroniser; test_mode is static in operation
set_false_path -from [get_ports {rst_n test_mode}]

# PORT DRIVE AND LOAD
set data_ports [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_ports
set_load 2 [all_outputs]
