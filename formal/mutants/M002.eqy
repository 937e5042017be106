# The mutant compares the exponent difference with >= instead of >. Both select the
# full shift when the difference equals the work width, so the adders are equal.
[gold]
read_slang -I{gold}/rtl/common {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/common/fn_fp32_add.sv --top fn_fp32_add
prep -top fn_fp32_add

[gate]
read_slang -I{gate}/rtl/common {gate}/rtl/common/fn_fp_pkg.sv {gate}/rtl/common/fn_fp32_add.sv --top fn_fp32_add
prep -top fn_fp32_add

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
