# link and constrain the module as its own timing run does
set ::env(SYN_WRITE_MODEL) 0
source $::env(SYN_DIR)/time_block.tcl

# worst path into each stage of the scratchpad pipelines
set stages [list \
  "read arbitration" {u_rd_group_valid/d* u_rd_group_row/d* rd_client_1_reg*/D} \
  "write arbitration" {u_wr_grant/d*} \
  "write map and first-half settings" {u_wr_high_swap/*/d* u_wr_map_1/d*} \
  "sleep controller inputs" {u_sleep/*} \
  "write merge and first write half" {wr_data_2_reg*/D wr_mask_2_reg*/D} \
  "second write half into the banks" {g_bank*/wr_data* g_bank*/wr_valid*} \
  "read row into the banks" {g_bank*/rd_row* g_bank*/rd_valid*} \
  "bank read data" {bank_data_reg*/D} \
  "first read half" {rd_net_mid_reg*/D} \
  "second read half" {rd_rsp_data_reg*/D}]

foreach {stage patterns} $stages {
  set pins {}
  foreach pattern $patterns {
    set pins [concat $pins [get_pins -quiet $pattern]]
  }
  if {[llength $pins] == 0} {
    puts "stage $stage: no endpoint matches $patterns"
    exit 1
  }
  set path [lindex [find_timing_paths -path_delay max -to $pins -group_path_count 1 \
    -sort_by_slack] 0]
  if {$path eq ""} {
    puts "stage $stage: no path"
    exit 1
  }
  puts [format "stage %-36s %8.1f ps  %s -> %s" $stage [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# The request ports are timed in the parent only, so they are timed here as
# if each came from a client register with no delay of its own. The figures
# leave out the client's clock to output delay and its wires.
set request_ports [get_ports {s_wr_req_* s_rd_req_*}]
set_input_delay 0 -clock core_clock $request_ports
set port_stages [list \
  "request ports to write arbitration" {u_wr_grant/d*} \
  "request ports to first-half settings" {u_wr_high_swap/*/d* u_wr_map_1/d*} \
  "request ports to read arbitration" {u_rd_group_valid/d* u_rd_group_row/d* rd_client_1_reg*/D}]

foreach {stage patterns} $port_stages {
  set pins {}
  foreach pattern $patterns {
    set pins [concat $pins [get_pins -quiet $pattern]]
  }
  set path [lindex [find_timing_paths -path_delay max -from $request_ports -to $pins \
    -group_path_count 1 -sort_by_slack] 0]
  if {$path eq ""} {
    puts "stage $stage: no path"
    exit 1
  }
  puts [format "stage %-36s %8.1f ps  %s -> %s" $stage [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
