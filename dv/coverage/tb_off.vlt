`verilator_config
// Testbenches and their models are not measured
coverage_off -file "*dv/*"
