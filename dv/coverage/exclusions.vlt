`verilator_config
// Coverage exclusions. Every line gives its reason above it.

// Only the RTL of rtl/core and rtl/lib is measured. The testbenches, the bound checkers and the
// simulation models of the PDK's RAM macros are not part of the design.
coverage_off -file "dv/*"
coverage_off -file "*gha_tb_cases.sv"
coverage_off -file "rtl/checkers/*"
coverage_off -file "rtl/lib/models/*"

// the standard package that the simulator itself supplies
coverage_off -file "*verilated_std.sv"

// The SECDED check matrix is built by constant functions that only set parameters, so Verilator
// evaluates them while it elaborates and no run can reach their lines.
coverage_off -file "rtl/include/gha_secded.vh"
coverage_off -file "rtl/lib/gha_secded_enc.v" -lines 14-25

// The decoder holds only continuous assignments, which have no point, and its copy of the column
// function above. The include file's exclusion does not reach that copy in the decoder's parameter
// sets, and the decoder's own file exclusion does.
coverage_off -file "rtl/lib/gha_secded_dec.v"
