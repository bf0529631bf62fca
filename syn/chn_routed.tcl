# The flow checks routing only at the end of detailed routing. This records the final
# database's state for scripts/pnr_report.py, and the log names any unrouted net.
utl::metric_int "route__routed" [design_is_routed -verbose]
