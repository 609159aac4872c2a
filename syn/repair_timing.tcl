# Timing of the synthesized netlist at the slow corner after buffering, before placement
set platform $::env(PLATFORM_DIR)
set results $::env(RESULTS_DIR)

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeram7_2048x39.lef
foreach lib [glob $platform/lib/NLDM/*_RVT_SS_nldm_*.lib* $platform/lib/NLDM/fakeram7_2048x39.lib] {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design plm_core
read_sdc $::env(PLM_ROOT)/syn/constraints.sdc

# The reset net has no buffer tree before placement, so its paths would only
# show the unbuffered fanout. They are timed after placement instead.
set_false_path -from [get_ports rst_n]

# Buffer trees for fanout, with no wire load, so logic depth shows
source $platform/setRC.tcl
set_max_fanout 16 [current_design]
repair_design -pre_placement -buffer_gain 4.0

puts "worst setup slack"
report_worst_slack -max
report_tns
report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 -fields {fanout} -digits 1

# Worst path into each unit, and out of the RAM macros. The g_ds units exist
# only with DUAL_STACK set.
foreach unit {u_frontend u_segment u_trie_walker u_hash_probe u_resolver u_update_engine
              u_update_expand u_update_bank u_allocator
              g_ds.u_trie_part2 g_ds.u_hash_probe_v6 g_ds.u_update_root
              g_ds.u_update_bank_v6 g_ds.u_update_bank_root g_ds.u_update_bank_link} {
  set cells [get_cells -quiet "${unit}.*"]
  if {[llength $cells] == 0} {
    continue
  }
  puts "unit $unit"
  report_checks -path_delay max -to $cells -group_path_count 1 -format end
}
puts "from macros"
report_checks -path_delay max -from [get_cells -quiet "*u_macro*"] -group_path_count 1 -fields {fanout} -digits 1
puts "from advance"
report_checks -path_delay max -from [get_cells -quiet "u_frontend.pipe.advance*"] -group_path_count 1 -fields {fanout} -digits 1
