source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# the reset net is one unbuffered fanout until the floorplan buffers it, so
# only data paths are timed here
set_false_path -from [get_ports rst_n]

# yosys leaves macro address and enable nets unbuffered, so they are
# buffered here as the floorplan would, with wires still of zero length
repair_design -pre_placement

report_design_area

# setup at WC
report_checks -path_delay max -scenes WC -format slack_only
report_tns -max
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 -format summary
report_checks -path_delay max -scenes WC -group_path_count 1 -fields {fanout}
report_checks -path_delay max -scenes WC -group_path_count 500 -endpoint_path_count 1 -slack_max 0 -format end

# hold at BC
report_checks -path_delay min -scenes BC -format slack_only
report_checks -path_delay min -scenes BC -group_path_count 5 -endpoint_path_count 1 -format summary
report_checks -path_delay min -scenes BC -group_path_count 1
