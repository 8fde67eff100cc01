`verilator_config

// The checkers are not the design, and their points inside unrolled function loops made the
// top-level model a fifth larger.
coverage_off -file "*rtl/sva/*"
coverage_off -file "*dv/coverage/*"
