`verilator_config

// Instrument the shipped RTL only
coverage_off -file "dv/*"
coverage_off -file "rtl/chk/*"
coverage_off -file "rtl/macros/*"
