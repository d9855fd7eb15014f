`verilator_config

// testbenches and macro models are not measured, and instrumenting them
// makes the test coroutine of the top-level testbench too large to compile
coverage_off -file "dv/*"
coverage_off -file "rtl/macros/*"
