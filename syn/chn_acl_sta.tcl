source $::env(PLATFORM_TCL)
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)
set_cmd_units -time ps

# High-fanout nets (the write bus to 704 macros, write masks, the mask-hash
# tie cells) get the buffer trees that placement would build. Without them a
# single driver sees thousands of pin loads and the report shows that, not the
# logic. Wires are not estimated before placement.
repair_design -pre_placement

set report $::env(REPORTS_DIR)/chn_timing_wc.txt
report_clock_properties clk > $report
report_wns -max >> $report
report_tns -max >> $report
report_checks -path_delay max -group_path_count 20 -sort_by_slack -format summary \
  -no_line_splits >> $report
