`verilator_config

// Testbenches and macro models carry no counters
coverage_off -file "dv/*"
