`verilator_config

// Only the design under rtl/ is counted. The testbenches, tests, bind files
// and proof checkers are left uninstrumented, which also keeps the covered
// top-level build close to the plain one.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/bind/*"
coverage_off -file "*formal/*"

// The RAM macro models stand in for the platform's hard macros, which synthesis
// takes from their libraries and never builds from this source. They are also
// instanced by the thousand in the macro form, where their counters alone would
// more than double the generated code.
coverage_off -file "*rtl/common/fakeregfile_*"
coverage_off -file "*rtl/common/fakeram_*"
