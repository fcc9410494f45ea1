`verilator_config

// Only the RTL under rtl/ is counted. The testbenches, tests, bind files and
// proof checkers are left uninstrumented, because their classes made the
// covered top-level build several times slower to compile.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/bind/*"
coverage_off -file "*formal/*"
