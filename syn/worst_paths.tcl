# Flow hook after floorplan (POST_FLOORPLAN_TCL): the worst setup paths, one per endpoint and
# sorted by slack: a one-line summary of up to 5000 per path group (syn/report.py picks the
# distinct signal pairs from it), the worst 30 per group in full, and 100 per group as JSON.
set fl_paths_args {-path_delay max -endpoint_path_count 1 -sort_by_slack}
report_checks {*}$fl_paths_args -group_path_count 5000 -format summary \
    > $::env(REPORTS_DIR)/2_worst_paths_summary.rpt
report_checks {*}$fl_paths_args -group_path_count 30 -fields {fanout} \
    > $::env(REPORTS_DIR)/2_worst_paths.rpt
report_checks {*}$fl_paths_args -group_path_count 100 -format json \
    > $::env(REPORTS_DIR)/2_worst_paths.json
