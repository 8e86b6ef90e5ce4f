`verilator_config
// Line coverage of the RTL only. The testbenches keep their cover points and covergroups,
// and their own lines would only add run time and, in the larger benches, a process body
// too large to compile.
coverage_off -file "*/dv/*"
