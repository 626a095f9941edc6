`verilator_config
// Count lines and branches of the RTL only
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/perf/*"
// Leave out the behavioural models of the ASAP7 register-file macros
coverage_off -file "*/rtl/asap7/*"
