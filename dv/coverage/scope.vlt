`verilator_config

// Count lines and branches of the RTL only. Cover points of the checkers
// stay counted, because coverage_off leaves user coverage alone.
coverage_off -file "*rtl/checkers/*"
coverage_off -file "*dv/*"
