`verilator_config

// The rotation unit takes the reader, writer and reciprocal of the vector unit, and with them the
// vector package and tables, of which it uses only a part.
lint_off -rule UNUSEDPARAM -file "*rtl/vec/fn_vec_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/vec/fn_vec_table_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec_pkg.sv"
